// idn_corr: correction and check unit of the codec.
// Function: one fold stage (idn_corr_fold) per Chien engine re-aligns the engine's
//   backward error-block stream to buffer words, folds the CRC-32 of the error pattern and
//   extracts the errors of the stored address tag and CRC; with the root count it checks
//   roots == deg, crc_calc ^ crc_lin == crc_stored ^ e_crc and atag_stored ^ e_atag ==
//   atag. Behind each fold stage a queue (idn_corr_q) holds the sector's error words until
//   its result is known: the words of a CORRECTED sector go on, those of an uncorrectable
//   one are discarded, so its slot stays as read. One read-modify-write engine
//   (idn_corr_rmw) on the correction buffer port serves every queue and flips the bits of
//   each released word (data, tag, CRC, parity and pad bits alike); a sector's result
//   leaves after its last write was accepted.
// Latency: last block of a sector accepted to its result about 6 cycles plus the
//   read-modify-write of all its words, two port cycles per word (the last one the read
//   latency of the buffer plus 4 cycles).
// Handshakes: blk, done, result valid/ready; buffer request valid/ready, responses in
//   order with no back-pressure.
module idn_corr #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    parameter type err_blk_t = logic,
    localparam int unsigned NE = CFG.NUM_LANES,
    localparam int unsigned ZB_W = (CFG.LANE_W > 8) ? $clog2(CFG.LANE_W / 8) : 1
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // Error blocks of the Chien engines, block B-1 down to block 0
    input  err_blk_t                       [             NE-1:0]           blk_i,
    input  logic                           [             NE-1:0]           blk_last_i,
    input  logic                           [             NE-1:0][ZB_W-1:0] blk_zb_i,
    input  logic                           [             NE-1:0]           blk_valid_i,
    output logic                           [             NE-1:0]           blk_ready_o,
    // Root counts, after each sector's last block
    input  idn_codec_pkg::idn_chien_done_t [             NE-1:0]           done_i,
    input  logic                           [             NE-1:0]           done_valid_i,
    output logic                           [             NE-1:0]           done_ready_o,
    // Slots of aborted jobs
    input  logic                           [CFG.BUF_SECTORS-1:0]           kill_i,
    // Buffer client port
    output buf_req_t                                                       buf_req_o,
    output logic                                                           buf_req_valid_o,
    input  logic                                                           buf_req_ready_i,
    input  buf_rsp_t                                                       buf_rsp_i,
    input  logic                                                           buf_rsp_valid_i,
    // Sector results
    output idn_pkg::idn_sec_res_t                                          res_o,
    output logic                                                           res_valid_o,
    input  logic                                                           res_ready_i
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_corr: illegal configuration");
  end

  localparam int unsigned DW = CFG.AXI_DW;

  logic                  [NE-1:0]                           wrd_end;
  idn_pkg::idn_slot_t    [NE-1:0]                           wrd_slot;
  logic                  [NE-1:0][idn_pkg::IDN_BWORD_W-1:0] wrd_idx;
  logic                  [NE-1:0][                  DW-1:0] wrd_mask;
  logic                  [NE-1:0]                           wrd_valid;
  logic                  [NE-1:0]                           wrd_ready;
  idn_pkg::idn_sec_res_t [NE-1:0]                           end_res;
  logic                  [NE-1:0]                           end_valid;
  logic                  [NE-1:0]                           end_ready;
  // Queue outputs: released words and end markers
  logic                  [NE-1:0]                           rel_end;
  idn_pkg::idn_slot_t    [NE-1:0]                           rel_slot;
  logic                  [NE-1:0][idn_pkg::IDN_BWORD_W-1:0] rel_idx;
  logic                  [NE-1:0][                  DW-1:0] rel_mask;
  logic                  [NE-1:0]                           rel_valid;
  logic                  [NE-1:0]                           rel_ready;
  idn_pkg::idn_sec_res_t [NE-1:0]                           rel_res;
  logic                  [NE-1:0]                           rel_res_ready;

  for (genvar e = 0; e < NE; e++) begin : g_fold
    idn_corr_fold #(
        .CFG      (CFG),
        .err_blk_t(err_blk_t)
    ) u_fold (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .blk_i       (blk_i[e]),
        .blk_last_i  (blk_last_i[e]),
        .blk_zb_i    (blk_zb_i[e]),
        .blk_valid_i (blk_valid_i[e]),
        .blk_ready_o (blk_ready_o[e]),
        .done_i      (done_i[e]),
        .done_valid_i(done_valid_i[e]),
        .done_ready_o(done_ready_o[e]),
        .wrd_end_o   (wrd_end[e]),
        .wrd_slot_o  (wrd_slot[e]),
        .wrd_idx_o   (wrd_idx[e]),
        .wrd_mask_o  (wrd_mask[e]),
        .wrd_valid_o (wrd_valid[e]),
        .wrd_ready_i (wrd_ready[e]),
        .end_o       (end_res[e]),
        .end_valid_o (end_valid[e]),
        .end_ready_i (end_ready[e])
    );

    idn_corr_q #(
        .CFG(CFG)
    ) u_q (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_end_i       (wrd_end[e]),
        .in_slot_i      (wrd_slot[e]),
        .in_idx_i       (wrd_idx[e]),
        .in_mask_i      (wrd_mask[e]),
        .in_valid_i     (wrd_valid[e]),
        .in_ready_o     (wrd_ready[e]),
        .in_res_i       (end_res[e]),
        .in_res_valid_i (end_valid[e]),
        .in_res_ready_o (end_ready[e]),
        .out_end_o      (rel_end[e]),
        .out_slot_o     (rel_slot[e]),
        .out_idx_o      (rel_idx[e]),
        .out_mask_o     (rel_mask[e]),
        .out_valid_o    (rel_valid[e]),
        .out_ready_i    (rel_ready[e]),
        .out_res_o      (rel_res[e]),
        .out_res_ready_i(rel_res_ready[e])
    );
  end

  idn_corr_rmw #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .NE       (NE)
  ) u_rmw (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wrd_end_i      (rel_end),
      .wrd_slot_i     (rel_slot),
      .wrd_idx_i      (rel_idx),
      .wrd_mask_i     (rel_mask),
      .wrd_valid_i    (rel_valid),
      .wrd_ready_o    (rel_ready),
      .end_i          (rel_res),
      .end_ready_o    (rel_res_ready),
      .kill_i         (kill_i),
      .buf_req_o      (buf_req_o),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_rsp_i      (buf_rsp_i),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .res_o          (res_o),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (res_ready_i)
  );

`ifndef SYNTHESIS
  for (genvar e = 0; e < NE; e++) begin : g_sva
    a_end_with_marker :
    assert property (@(posedge clk_i) disable iff (!rst_ni) end_ready[e] |-> end_valid[e]);
  end
`endif

endmodule
