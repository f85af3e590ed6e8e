// idn_buf_if: signals of the buffer manager ports, for the testbench.
// Function: one interface instance connects the DUT and the testbench classes.
// Latency, handshakes: none (wires only).
interface idn_buf_if (
    input logic clk
);
  import buf_tb_pkg::*;

  logic                                           rst_n;
  buf_req_t               [            N_CLI-1:0] req;
  logic                   [            N_CLI-1:0] req_valid;
  logic                   [            N_CLI-1:0] req_ready;
  buf_rsp_t               [            N_CLI-1:0] rsp;
  logic                   [            N_CLI-1:0] rsp_valid;
  idn_pkg::idn_res_req_t                          res_req;
  logic                                           res_req_valid;
  logic                                           res_req_ready;
  idn_pkg::idn_res_rsp_t                          res_rsp;
  logic                                           res_rsp_valid;
  logic                                           res_rsp_ready;
  idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_slot;
  logic                   [            N_NXT-1:0] nxt_valid;
  logic                   [            N_NXT-1:0] nxt_ready;
  idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_rsp;
  logic                   [            N_NXT-1:0] nxt_rsp_valid;
  idn_pkg::idn_free_req_t [           N_FREE-1:0] free;
  logic                   [           N_FREE-1:0] free_valid;
  logic                   [           N_FREE-1:0] free_ready;
  idn_pkg::idn_ctl_t                              ctl;
  logic                   [idn_pkg::IDN_SLOT_W:0] free_count;
  logic                   [idn_pkg::IDN_SLOT_W:0] prog_room;
  idn_pkg::idn_res_rel_t                          rel;
  logic                                           rel_valid;
  logic                                           rel_ready;
  longint unsigned                                cycle;

endinterface
