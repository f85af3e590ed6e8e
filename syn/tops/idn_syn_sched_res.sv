// idn_syn_sched_res: synthesis top of the buffer reservation unit
//   (idn_sched_res), a part of the die scheduler for its layout run.
// Function: idn_sched_res with the configuration of idn_syn_pkg (selected by IDN_CFG), port
//   for port.
// Latency, handshakes: those of idn_sched_res (wiring only).
module idn_syn_sched_res
  import idn_pkg::*;
  import idn_sched_pkg::*;
  import idn_syn_pkg::CFG;
#(
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W,
    localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Die views and pulses
    input  idn_tag_t     [NUM_DIES-1:0][    N_ENT-1:0]               ent_tag_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0][IDN_SECT_W:0] ent_cnt_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_q_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_ok_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_ab_i,
    input  logic         [NUM_DIES-1:0]                              rd_valid_i,
    input  logic         [NUM_DIES-1:0][ IDN_SECT_W:0]               rd_cnt_i,
    input  logic         [NUM_DIES-1:0]                              rd_pri_i,
    input  logic         [NUM_DIES-1:0]                              rd_rt_i,
    output logic         [NUM_DIES-1:0]                              rd_defer_o,
    output logic         [NUM_DIES-1:0]                              rd_take_o,
    output logic         [NUM_DIES-1:0]                              rd_done_o,
    output logic         [NUM_DIES-1:0]                              prog_take_o,
    output logic         [      EW-1:0]                              prog_take_ent_o,
    output logic         [NUM_DIES-1:0]                              prog_done_o,
    output logic         [      EW-1:0]                              prog_done_ent_o,
    output idn_slot_t                                                head_o,
    // Buffer manager
    output idn_res_req_t                                             res_req_o,
    output logic                                                     res_req_valid_o,
    input  logic                                                     res_req_ready_i,
    input  idn_res_rsp_t                                             res_rsp_i,
    input  logic                                                     res_rsp_valid_i,
    output logic                                                     res_rsp_ready_o,
    input  logic         [IDN_SLOT_W:0]                              buf_free_i,
    input  logic         [IDN_SLOT_W:0]                              buf_prog_room_i,
    // Program fetch requests (completed from the command store by the caller)
    output logic                                                     fetch_valid_o,
    input  logic                                                     fetch_ready_i,
    output idn_tag_t                                                 fetch_tag_o,
    output idn_slot_t                                                fetch_head_o,
    // The unit's remaining ports, as in its header
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_old_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_pend_i,
    input  logic         [NUM_DIES-1:0]                              prog_act_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_cbr_ok_i,
    input  logic         [NUM_DIES-1:0]                              prog_old_cb_i,
    input  logic         [NUM_DIES-1:0]                              prog_head_cb_i,
    output logic         [NUM_DIES-1:0]                              cb_wait_o,
    input  logic         [NUM_DIES-1:0][IDN_DIE_W-1:0]               prog_old_sdie_i,
    input  logic         [NUM_DIES-1:0][       EW-1:0]               prog_old_sent_i,
    output logic         [NUM_DIES-1:0]                              cbr_cut_o,
    output logic         [NUM_DIES-1:0]                              cbr_done_o,
    output logic         [      EW-1:0]                              cbr_cut_ent_o,
    output logic         [      EW-1:0]                              cbr_done_ent_o,
    output logic                                                     cb_head_valid_o,
    output idn_tag_t                                                 cb_head_tag_o
);

  idn_sched_res #(
      .CFG(CFG)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ent_tag_i      (ent_tag_i),
      .ent_cnt_i      (ent_cnt_i),
      .ent_prog_q_i   (ent_prog_q_i),
      .ent_prog_ok_i  (ent_prog_ok_i),
      .ent_prog_ab_i  (ent_prog_ab_i),
      .rd_valid_i     (rd_valid_i),
      .rd_cnt_i       (rd_cnt_i),
      .rd_pri_i       (rd_pri_i),
      .rd_rt_i        (rd_rt_i),
      .rd_defer_o     (rd_defer_o),
      .rd_take_o      (rd_take_o),
      .rd_done_o      (rd_done_o),
      .prog_take_o    (prog_take_o),
      .prog_take_ent_o(prog_take_ent_o),
      .prog_done_o    (prog_done_o),
      .prog_done_ent_o(prog_done_ent_o),
      .head_o         (head_o),
      .res_req_o      (res_req_o),
      .res_req_valid_o(res_req_valid_o),
      .res_req_ready_i(res_req_ready_i),
      .res_rsp_i      (res_rsp_i),
      .res_rsp_valid_i(res_rsp_valid_i),
      .res_rsp_ready_o(res_rsp_ready_o),
      .buf_free_i     (buf_free_i),
      .buf_prog_room_i(buf_prog_room_i),
      .fetch_valid_o  (fetch_valid_o),
      .fetch_ready_i  (fetch_ready_i),
      .fetch_tag_o    (fetch_tag_o),
      .fetch_head_o   (fetch_head_o),
      .ent_prog_old_i (ent_prog_old_i),
      .ent_prog_pend_i(ent_prog_pend_i),
      .prog_act_i     (prog_act_i),
      .ent_cbr_ok_i   (ent_cbr_ok_i),
      .prog_old_cb_i  (prog_old_cb_i),
      .prog_head_cb_i (prog_head_cb_i),
      .cb_wait_o      (cb_wait_o),
      .prog_old_sdie_i(prog_old_sdie_i),
      .prog_old_sent_i(prog_old_sent_i),
      .cbr_cut_o      (cbr_cut_o),
      .cbr_done_o     (cbr_done_o),
      .cbr_cut_ent_o  (cbr_cut_ent_o),
      .cbr_done_ent_o (cbr_done_ent_o),
      .cb_head_valid_o(cb_head_valid_o),
      .cb_head_tag_o  (cb_head_tag_o)
  );

endmodule
