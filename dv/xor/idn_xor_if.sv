// idn_xor_if: signals of the XOR engine ports, for the testbench.
// Function: one interface instance connects the DUT and the testbench classes.
// Latency, handshakes: none (wires only).
interface idn_xor_if (
    input logic clk
);
  import xor_tb_pkg::*;

  logic                                 rst_n;
  idn_pkg::idn_xor_cmd_t                cmd;
  logic                                 cmd_valid;
  logic                                 cmd_ready;
  idn_pkg::idn_xor_sw_t     [N_STR-1:0] sw;
  buf_word_t                [N_STR-1:0] sw_data;
  logic                     [N_STR-1:0] sw_valid;
  logic                     [N_STR-1:0] sw_ready;
  idn_pkg::idn_xor_poison_t             poison;
  logic                                 poison_valid;
  idn_pkg::idn_xor_poison_t             pout;
  logic                                 pout_valid;
  idn_pkg::idn_xor_ro_t                 ro;
  buf_word_t                            ro_data;
  logic                                 ro_valid;
  logic                                 ro_ready;
  idn_pkg::idn_xor_st_t     [ NCTX-1:0] st;
  longint unsigned                      cycle;

endinterface
