// idn_syn_xor: synthesis and layout top of the XOR engine (idn_xor, u_xor).
// Function: idn_xor with the configuration of idn_syn_pkg and the buffer word as its word
//   type (as idn_top), port for port.
// Latency, handshakes: those of idn_xor (wiring only).
module idn_syn_xor
  import idn_syn_pkg::*;
#(
    localparam int unsigned NCTX  = idn_pkg::idn_xor_ctxs(CFG),
    localparam int unsigned N_STR = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Command port
    input  idn_pkg::idn_xor_cmd_t                cmd_i,
    input  logic                                 cmd_valid_i,
    output logic                                 cmd_ready_o,
    // Accumulate streams (0: program data, 1: corrected read data)
    input  idn_pkg::idn_xor_sw_t     [N_STR-1:0] sw_i,
    input  buf_word_t                [N_STR-1:0] sw_data_i,
    input  logic                     [N_STR-1:0] sw_valid_i,
    output logic                     [N_STR-1:0] sw_ready_o,
    // Poison port (the DMA) and outcome port (the recovery engine)
    input  idn_pkg::idn_xor_poison_t             poison_i,
    input  logic                                 poison_valid_i,
    input  idn_pkg::idn_xor_poison_t             pout_i,
    input  logic                                 pout_valid_i,
    // Read-out stream
    output idn_pkg::idn_xor_ro_t                 ro_o,
    output buf_word_t                            ro_data_o,
    output logic                                 ro_valid_o,
    input  logic                                 ro_ready_i,
    // Status vector, one entry per context
    output idn_pkg::idn_xor_st_t     [ NCTX-1:0] st_o
);

  idn_xor #(
      .CFG   (CFG),
      .word_t(buf_word_t)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_i         (cmd_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .sw_i          (sw_i),
      .sw_data_i     (sw_data_i),
      .sw_valid_i    (sw_valid_i),
      .sw_ready_o    (sw_ready_o),
      .poison_i      (poison_i),
      .poison_valid_i(poison_valid_i),
      .pout_i        (pout_i),
      .pout_valid_i  (pout_valid_i),
      .ro_o          (ro_o),
      .ro_data_o     (ro_data_o),
      .ro_valid_o    (ro_valid_o),
      .ro_ready_i    (ro_ready_i),
      .st_o          (st_o)
  );

endmodule
