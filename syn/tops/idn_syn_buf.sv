// idn_syn_buf: synthesis top of the buffer manager (idn_buf).
// Function: idn_buf with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_buf (wiring only).
module idn_syn_buf
  import idn_syn_pkg::*;
#(
    localparam int unsigned N_CLI  = CFG.NUM_CH + CFG.NUM_LANES + 3,
    localparam int unsigned N_NXT  = CFG.NUM_CH + 1,
    localparam int unsigned N_FREE = CFG.NUM_CH + 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Client ports: request (valid/ready) and read response (valid)
    input  buf_req_t               [            N_CLI-1:0] req_i,
    input  logic                   [            N_CLI-1:0] req_valid_i,
    output logic                   [            N_CLI-1:0] req_ready_o,
    output buf_rsp_t               [            N_CLI-1:0] rsp_o,
    output logic                   [            N_CLI-1:0] rsp_valid_o,
    // Reservations from the die scheduler
    input  idn_pkg::idn_res_req_t                          res_req_i,
    input  logic                                           res_req_valid_i,
    output logic                                           res_req_ready_o,
    output idn_pkg::idn_res_rsp_t                          res_rsp_o,
    output logic                                           res_rsp_valid_o,
    input  logic                                           res_rsp_ready_i,
    // Next-slot lookups (channels, then the DMA)
    input  idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_slot_i,
    input  logic                   [            N_NXT-1:0] nxt_valid_i,
    output logic                   [            N_NXT-1:0] nxt_ready_o,
    output idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_rsp_o,
    output logic                   [            N_NXT-1:0] nxt_rsp_valid_o,
    // Frees (channels, the DMA, the recovery engine)
    input  idn_pkg::idn_free_req_t [           N_FREE-1:0] free_i,
    input  logic                   [           N_FREE-1:0] free_valid_i,
    output logic                   [           N_FREE-1:0] free_ready_o,
    // Chain releases from the die scheduler
    input  idn_pkg::idn_res_rel_t                          rel_i,
    input  logic                                           rel_valid_i,
    output logic                                           rel_ready_o,
    // Control and status
    input  idn_pkg::idn_ctl_t                              ctl_i,
    output logic                   [idn_pkg::IDN_SLOT_W:0] free_count_o,
    output logic                   [idn_pkg::IDN_SLOT_W:0] prog_room_o
);

  idn_buf #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (req_i),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .rsp_o          (rsp_o),
      .rsp_valid_o    (rsp_valid_o),
      .res_req_i      (res_req_i),
      .res_req_valid_i(res_req_valid_i),
      .res_req_ready_o(res_req_ready_o),
      .res_rsp_o      (res_rsp_o),
      .res_rsp_valid_o(res_rsp_valid_o),
      .res_rsp_ready_i(res_rsp_ready_i),
      .nxt_slot_i     (nxt_slot_i),
      .nxt_valid_i    (nxt_valid_i),
      .nxt_ready_o    (nxt_ready_o),
      .nxt_rsp_o      (nxt_rsp_o),
      .nxt_rsp_valid_o(nxt_rsp_valid_o),
      .free_i         (free_i),
      .free_valid_i   (free_valid_i),
      .free_ready_o   (free_ready_o),
      .rel_i          (rel_i),
      .rel_valid_i    (rel_valid_i),
      .rel_ready_o    (rel_ready_o),
      .ctl_i          (ctl_i),
      .free_count_o   (free_count_o),
      .prog_room_o    (prog_room_o)
  );

endmodule
