// idn_syn_fe_disp: layout top of the front end's dispatch (idn_fe_disp, u_fe.u_disp).
// Function: idn_fe_disp with the configuration of idn_syn_pkg and its default XOR options
//   (those of idn_fe), port for port.
// Latency, handshakes: those of idn_fe_disp (wiring only).
module idn_syn_fe_disp
  import idn_syn_pkg::*;
#(
    localparam int unsigned NSQ    = CFG.NUM_SQ,
    localparam int unsigned RW     = idn_pkg::IDN_RIDX_W,
    localparam int unsigned BPD    = 512 / CFG.AXI_DW,
    localparam int unsigned WORD_W = (BPD > 1) ? $clog2(BPD) : 1,
    localparam int unsigned NDIES  = idn_pkg::idn_num_dies(CFG),
    localparam int unsigned XCTX   = idn_pkg::idn_xor_ctxs(CFG),
    localparam int unsigned XN     = (XCTX > 0) ? XCTX : 1
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Registers
    input  idn_pkg::idn_ring_regs_t [                NSQ-1:0]         ring_regs_i,
    input  logic                    [                    3:0]         page_bits_i,
    // Prefetch buffer
    input  logic                    [                NSQ-1:0]         dsc_avail_i,
    input  logic                    [                NSQ-1:0][RW-1:0] dsc_idx_i,
    output logic                                                      dsc_rd_en_o,
    output logic                    [                    1:0]         dsc_rd_ring_o,
    output logic                    [             WORD_W-1:0]         dsc_rd_word_o,
    input  logic                    [         CFG.AXI_DW-1:0]         dsc_rd_data_i,
    output logic                                                      dsc_pop_o,
    output logic                    [                    1:0]         dsc_pop_ring_o,
    // Commands to the die scheduler, credits back
    output idn_pkg::idn_cmd_t                                         cmd_o,
    output logic                                                      cmd_valid_o,
    input  logic                    [              NDIES-1:0]         cmd_credit_i,
    // Tag table
    input  logic                    [       CFG.NUM_TAGS-1:0]         tag_busy_i,
    input  logic                    [       CFG.NUM_TAGS-1:0]         tag_cplw_i,
    output logic                                                      tag_set_o,
    output logic                                                      tag_set_cmd_o,
    output idn_pkg::idn_tag_t                                         tag_set_tag_o,
    output logic                    [                    1:0]         tag_set_ring_o,
    output logic                    [                    1:0]         tag_set_cls_o,
    output logic                                                      tag_set_irq_o,
    output idn_pkg::idn_sgl_t                                         tag_set_sgl_o,
    // Invalid completions
    input  logic                    [                NSQ-1:0]         inv_free_i,
    output logic                                                      inv_push_o,
    output logic                    [                    1:0]         inv_ring_o,
    output idn_pkg::idn_tag_t                                         inv_tag_o,
    output logic                                                      inv_tag_ok_o,
    output logic                    [                    1:0]         inv_cls_o,
    output logic                                                      inv_irq_o,
    // TAG_BUSY error event
    output logic                                                      err_valid_o,
    input  logic                                                      err_ready_i,
    output idn_pkg::idn_tag_t                                         err_tag_o,
    output logic                    [                    1:0]         err_ring_o,
    output logic                    [                 RW-1:0]         err_ridx_o,
    // XOR engine command port and context status
    output idn_pkg::idn_xor_cmd_t                                     xcmd_o,
    output logic                                                      xcmd_valid_o,
    input  logic                                                      xcmd_ready_i,
    input  idn_pkg::idn_xor_st_t    [                 XN-1:0]         xst_i,
    // Context read requests of the readers
    input  logic                    [idn_pkg::IDN_XCTX_W-1:0]         xrd_ctx_i,
    input  logic                                                      xrd_valid_i,
    output logic                                                      xrd_ready_o,
    // XOR read-outs to the read-out unit
    output idn_pkg::idn_xro_req_t                                     xro_o,
    output logic                                                      xro_valid_o,
    input  logic                                                      xro_ready_i,
    // Abort by tag and completion requests taken (the aside slots and context locks)
    input  logic                                                      abort_valid_i,
    input  idn_pkg::idn_tag_t                                         abort_tag_i,
    input  logic                                                      cpl_fire_i,
    input  idn_pkg::idn_tag_t                                         cpl_tag_i
);

  idn_fe_disp #(
      .CFG (CFG),
      .XCTX(XCTX)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_regs_i   (ring_regs_i),
      .page_bits_i   (page_bits_i),
      .dsc_avail_i   (dsc_avail_i),
      .dsc_idx_i     (dsc_idx_i),
      .dsc_rd_en_o   (dsc_rd_en_o),
      .dsc_rd_ring_o (dsc_rd_ring_o),
      .dsc_rd_word_o (dsc_rd_word_o),
      .dsc_rd_data_i (dsc_rd_data_i),
      .dsc_pop_o     (dsc_pop_o),
      .dsc_pop_ring_o(dsc_pop_ring_o),
      .cmd_o         (cmd_o),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_credit_i  (cmd_credit_i),
      .tag_busy_i    (tag_busy_i),
      .tag_cplw_i    (tag_cplw_i),
      .tag_set_o     (tag_set_o),
      .tag_set_cmd_o (tag_set_cmd_o),
      .tag_set_tag_o (tag_set_tag_o),
      .tag_set_ring_o(tag_set_ring_o),
      .tag_set_cls_o (tag_set_cls_o),
      .tag_set_irq_o (tag_set_irq_o),
      .tag_set_sgl_o (tag_set_sgl_o),
      .inv_free_i    (inv_free_i),
      .inv_push_o    (inv_push_o),
      .inv_ring_o    (inv_ring_o),
      .inv_tag_o     (inv_tag_o),
      .inv_tag_ok_o  (inv_tag_ok_o),
      .inv_cls_o     (inv_cls_o),
      .inv_irq_o     (inv_irq_o),
      .err_valid_o   (err_valid_o),
      .err_ready_i   (err_ready_i),
      .err_tag_o     (err_tag_o),
      .err_ring_o    (err_ring_o),
      .err_ridx_o    (err_ridx_o),
      .xcmd_o        (xcmd_o),
      .xcmd_valid_o  (xcmd_valid_o),
      .xcmd_ready_i  (xcmd_ready_i),
      .xst_i         (xst_i),
      .xrd_ctx_i     (xrd_ctx_i),
      .xrd_valid_i   (xrd_valid_i),
      .xrd_ready_o   (xrd_ready_o),
      .xro_o         (xro_o),
      .xro_valid_o   (xro_valid_o),
      .xro_ready_i   (xro_ready_i),
      .abort_valid_i (abort_valid_i),
      .abort_tag_i   (abort_tag_i),
      .cpl_fire_i    (cpl_fire_i),
      .cpl_tag_i     (cpl_tag_i)
  );

endmodule
