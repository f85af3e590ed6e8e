// idn_syn_sched_die: synthesis top of the per-die engine
//   (idn_sched_die), a part of the die scheduler for its layout run.
// Function: idn_sched_die with the configuration of idn_syn_pkg (selected by IDN_CFG), port
//   for port.
// Latency, handshakes: those of idn_sched_die (wiring only).
module idn_syn_sched_die
  import idn_pkg::*;
  import idn_sched_pkg::*;
  import idn_syn_pkg::CFG;
#(
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input idn_ctl_t ctl_i,
    // Command insert (commands of this die) and queue credits
    input logic ins_valid_i,
    input idn_cmd_t ins_cmd_i,
    output logic [EW-1:0] ins_idx_o,  // entry a command would take
    output logic credit_o,
    // Program reservations, in command order (shared logic walks its order FIFO)
    output idn_tag_t [N_ENT-1:0] ent_tag_o,
    output logic [N_ENT-1:0][IDN_SECT_W:0] ent_cnt_o,  // selected sectors
    output logic [N_ENT-1:0] ent_prog_q_o,  // queued program without slots
    output logic [N_ENT-1:0] ent_prog_ok_o,  // ... allowed to reserve now
    output logic [N_ENT-1:0] ent_prog_ab_o,  // ... aborted: cut when taken
    output logic [N_ENT-1:0] ent_rd_hold_o,  // read holding slots, data not yet out
    input logic prog_take_i,
    input logic [EW-1:0] prog_take_ent_i,
    input logic prog_done_i,
    input logic [EW-1:0] prog_done_ent_i,
    // Read and retry reservations
    output logic res_valid_o,
    output logic res_rt_o,
    output logic [IDN_SECT_W:0] res_cnt_o,
    input logic res_defer_i,  // held back by the channel share: not waited for
    input logic res_take_i,
    input logic res_done_i,
    input idn_slot_t res_head_i,  // with res_done_i and prog_done_i
    // Program data in the buffer (DMA pulse, all dies)
    input logic prog_ready_valid_i,
    input idn_tag_t prog_ready_tag_i,
    input logic prog_ready_err_i,  // fetch failed or aborted: slots already freed
    // Candidate operation to the channel arbiter
    output logic cand_valid_o,
    output logic cand_read_o,
    output sch_cand_t cand_o,
    input logic cand_take_i,
    input logic issued_i,
    input logic cancel_i,  // the build of the candidate taken last was dropped
    // Channel events of this die, and channel-wide reset events
    input logic ev_valid_i,
    input idn_op_ev_t ev_i,
    input logic chan_tmo_i,
    input logic chan_rst_done_i,
    // Retry requests of this die
    input logic rt_valid_i,
    output logic rt_ready_o,
    input sch_rt_t rt_i,
    // Abort by tag (all dies)
    input logic abort_valid_i,
    input idn_tag_t abort_tag_i,
    // CUT events
    output logic cut_valid_o,
    input logic cut_ready_i,
    output sch_cut_t cut_o,
    // Chain release: the slots of a read that timed out before its data came out
    output logic rel_valid_o,
    input logic rel_ready_i,
    output idn_res_rel_t rel_o,
    // Status
    output logic idle_o,
    // The unit's remaining ports, as in its header
    input logic ins_cb_i,
    input logic ins_cbp_i,
    input logic ins_ab_i,
    input logic [EW-1:0] ins_sent_i,
    input logic ins_cbsd_i,
    input logic cbr_cut_i,
    input logic [EW-1:0] cbr_cut_ent_i,
    input logic cbr_done_i,
    input logic [EW-1:0] cbr_done_ent_i,
    input logic cb_valid_i,
    input idn_cb_done_t cb_i,
    input logic cbf_take_i,
    input logic [CFG.NUM_CH-1:0] ch_rst_i,
    output logic [N_ENT-1:0] ent_prog_old_o,
    output logic [N_ENT-1:0] ent_prog_pend_o,
    output logic prog_act_o,
    output logic [N_ENT-1:0] ent_cbr_ok_o,
    output logic prog_old_cb_o,
    output logic prog_head_cb_o,
    input logic cb_wait_i,
    output logic [IDN_DIE_W-1:0] prog_old_sdie_o,
    output logic [EW-1:0] prog_old_sent_o,
    output logic cb_hit_o,
    output logic cbf_valid_o,
    output sch_cbf_t cbf_o
);

  idn_sched_die #(
      .CFG(CFG)
  ) u_unit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctl_i             (ctl_i),
      .ins_valid_i       (ins_valid_i),
      .ins_cmd_i         (ins_cmd_i),
      .ins_idx_o         (ins_idx_o),
      .credit_o          (credit_o),
      .ent_tag_o         (ent_tag_o),
      .ent_cnt_o         (ent_cnt_o),
      .ent_prog_q_o      (ent_prog_q_o),
      .ent_prog_ok_o     (ent_prog_ok_o),
      .ent_prog_ab_o     (ent_prog_ab_o),
      .ent_rd_hold_o     (ent_rd_hold_o),
      .prog_take_i       (prog_take_i),
      .prog_take_ent_i   (prog_take_ent_i),
      .prog_done_i       (prog_done_i),
      .prog_done_ent_i   (prog_done_ent_i),
      .res_valid_o       (res_valid_o),
      .res_rt_o          (res_rt_o),
      .res_cnt_o         (res_cnt_o),
      .res_defer_i       (res_defer_i),
      .res_take_i        (res_take_i),
      .res_done_i        (res_done_i),
      .res_head_i        (res_head_i),
      .prog_ready_valid_i(prog_ready_valid_i),
      .prog_ready_tag_i  (prog_ready_tag_i),
      .prog_ready_err_i  (prog_ready_err_i),
      .cand_valid_o      (cand_valid_o),
      .cand_read_o       (cand_read_o),
      .cand_o            (cand_o),
      .cand_take_i       (cand_take_i),
      .issued_i          (issued_i),
      .cancel_i          (cancel_i),
      .ev_valid_i        (ev_valid_i),
      .ev_i              (ev_i),
      .chan_tmo_i        (chan_tmo_i),
      .chan_rst_done_i   (chan_rst_done_i),
      .rt_valid_i        (rt_valid_i),
      .rt_ready_o        (rt_ready_o),
      .rt_i              (rt_i),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .cut_valid_o       (cut_valid_o),
      .cut_ready_i       (cut_ready_i),
      .cut_o             (cut_o),
      .rel_valid_o       (rel_valid_o),
      .rel_ready_i       (rel_ready_i),
      .rel_o             (rel_o),
      .idle_o            (idle_o),
      .ins_cb_i          (ins_cb_i),
      .ins_cbp_i         (ins_cbp_i),
      .ins_ab_i          (ins_ab_i),
      .ins_sent_i        (ins_sent_i),
      .ins_cbsd_i        (ins_cbsd_i),
      .cbr_cut_i         (cbr_cut_i),
      .cbr_cut_ent_i     (cbr_cut_ent_i),
      .cbr_done_i        (cbr_done_i),
      .cbr_done_ent_i    (cbr_done_ent_i),
      .cb_valid_i        (cb_valid_i),
      .cb_i              (cb_i),
      .cbf_take_i        (cbf_take_i),
      .ch_rst_i          (ch_rst_i),
      .ent_prog_old_o    (ent_prog_old_o),
      .ent_prog_pend_o   (ent_prog_pend_o),
      .prog_act_o        (prog_act_o),
      .ent_cbr_ok_o      (ent_cbr_ok_o),
      .prog_old_cb_o     (prog_old_cb_o),
      .prog_head_cb_o    (prog_head_cb_o),
      .cb_wait_i         (cb_wait_i),
      .prog_old_sdie_o   (prog_old_sdie_o),
      .prog_old_sent_o   (prog_old_sent_o),
      .cb_hit_o          (cb_hit_o),
      .cbf_valid_o       (cbf_valid_o),
      .cbf_o             (cbf_o)
  );

endmodule
