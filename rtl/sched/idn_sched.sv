// idn_sched: die scheduler.
// Function: one idn_sched_die engine per die (entries, block CAM, merge, suspend, cache,
//   retry, reset state), the command store and copyback head RAM (idn_sched_cst, one read
//   port: builder, then program fetches, then retries), buffer reservations (idn_sched_res),
//   the program fetch sender (idn_sched_pf), channel arbitration and operation building
//   (idn_sched_bld), the channel share of read reservations (idn_sched_share), the retry
//   request port (idn_sched_rtq) and the event path to the recovery engine (idn_sched_evq).
//   A copyback is a read entry on its source die and a program entry on its destination die
//   (loaded one cycle later); its outcome (cb_i) makes the program entry's fetch.
// Latency: a command is inserted at its die the cycle after acceptance (eligible one cycle
//   later); a ready operation reaches its channel 4 to 5 cycles after its die is chosen;
//   events reach rec_ev_o 2 cycles after the pulse. Timeout, reset-done and take pulses act
//   on the die state in the next cycle; a die's offers are registered.
// Handshakes: cmd_i credited per die (cmd_credit_o one pulse per freed entry); op_o,
//   rec_ev_o, retry_i, res_req_o, res_rsp_i, res_rel_o and prog_fetch_o valid/ready;
//   op_ev_i, prog_ready_* (err: the fetch failed or was aborted, the DMA freed the chain),
//   abort_* pulses; buf_free_i and buf_prog_room_i levels; land_i one pulse per sector a
//   channel landed; cb_i valid/ready with cb_ready_o constant high (registered).
module idn_sched
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    // Liveness check (simulation): cycles a queue entry may wait while its channel is healthy
    parameter int unsigned LIVE_BOUND = 1000000,
    // Liveness check (simulation): cycles a copyback's program entry may wait for its read's
    // outcome while its source channel is healthy (0: not checked)
    parameter int unsigned CB_BOUND = 0,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Commands from the front end, credited per die
    input  idn_cmd_t                         cmd_i,
    input  logic                             cmd_valid_i,
    output logic            [  NUM_DIES-1:0] cmd_credit_o,
    // Operations to the channel sequencers
    output idn_op_t         [CFG.NUM_CH-1:0] op_o,
    output logic            [CFG.NUM_CH-1:0] op_valid_o,
    input  logic            [CFG.NUM_CH-1:0] op_ready_i,
    // Per die: its sequencer context takes an operation at once (pending register free)
    input  logic            [  NUM_DIES-1:0] seq_room_i,
    // Operation events from the channel sequencers (pulses)
    input  idn_op_ev_t      [CFG.NUM_CH-1:0] op_ev_i,
    input  logic            [CFG.NUM_CH-1:0] op_ev_valid_i,
    input  logic            [CFG.NUM_CH-1:0] land_i,              // sector landed, per channel
    // Events to the recovery engine
    output idn_op_ev_t                       rec_ev_o,
    output logic                             rec_ev_valid_o,
    input  logic                             rec_ev_ready_i,
    // Retry requests from the recovery engine
    input  idn_retry_req_t                   retry_i,
    input  logic                             retry_valid_i,
    output logic                             retry_ready_o,
    // Buffer reservations
    output idn_res_req_t                     res_req_o,
    output logic                             res_req_valid_o,
    input  logic                             res_req_ready_i,
    input  idn_res_rsp_t                     res_rsp_i,
    input  logic                             res_rsp_valid_i,
    output logic                             res_rsp_ready_o,
    input  logic            [  IDN_SLOT_W:0] buf_free_i,          // free slots
    input  logic            [  IDN_SLOT_W:0] buf_prog_room_i,     // slots programs may still take
    // Chain releases (reads that timed out before their data came out)
    output idn_res_rel_t                     res_rel_o,
    output logic                             res_rel_valid_o,
    input  logic                             res_rel_ready_i,
    // Program data fetches to the DMA, and their completion
    output idn_prog_fetch_t                  prog_fetch_o,
    output logic                             prog_fetch_valid_o,
    input  logic                             prog_fetch_ready_i,
    input  idn_tag_t                         prog_ready_tag_i,
    input  logic                             prog_ready_valid_i,
    input  logic                             prog_ready_err_i,
    // Copyback outcomes from the recovery engine
    input  idn_cb_done_t                     cb_i,
    input  logic                             cb_valid_i,
    output logic                             cb_ready_o,
    // Control
    input  idn_ctl_t                         ctl_i,
    input  logic                             abort_valid_i,
    input  idn_tag_t                         abort_tag_i
);

  localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL;
  localparam int unsigned EW = SCH_ENT_W;
  localparam int unsigned DPC = CFG.DIES_PER_CH;
  localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int unsigned TW = $clog2(CFG.NUM_TAGS);

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_sched: illegal configuration");
  end
  if (CFG.DIE_Q_DEPTH < 2) begin : g_check_depth
    $fatal(1, "idn_sched: DIE_Q_DEPTH must be at least 2");
  end
  // The program quota must leave room for the largest read reservation (two planes of a
  // full page); the buffer manager limits the quota to BUF_SECTORS minus that.
  if (CFG.BUF_SECTORS < 2 * CFG.PLANES * idn_spp(CFG)) begin : g_check_quota_room
    $fatal(1, "idn_sched: the buffer cannot hold a program page and the largest read");
  end

  // ---------------------------------------------------------------------------------------
  // Command store and head RAM; its read port serves the builder, then program fetches, then
  // retries (fixed priority)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned R_BLD = 0;
  localparam int unsigned R_FETCH = 1;
  localparam int unsigned R_RETRY = 2;

  logic [2:0] ram_req, ram_gnt;
  idn_tag_t [2:0] ram_tag;
  idn_cmd_t ram_data;
  idn_slot_t ram_head, res_head;
  logic cb_head_wr;
  idn_tag_t cb_head_tag;

  idn_sched_cst #(
      .CFG(CFG)
  ) u_cst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_i      (cmd_i),
      .cmd_valid_i(cmd_valid_i),
      .head_wr_i  (cb_head_wr),
      .head_tag_i (cb_head_tag),
      .head_i     (res_head),
      .ram_req_i  (ram_req),
      .ram_tag_i  (ram_tag),
      .ram_gnt_o  (ram_gnt),
      .ram_data_o (ram_data),
      .ram_head_o (ram_head)
  );

  // ---------------------------------------------------------------------------------------
  // Die engines
  // ---------------------------------------------------------------------------------------
  logic [NUM_DIES-1:0] ins_valid, credit, res_valid, res_rt, res_take, res_done;
  logic [NUM_DIES-1:0] prog_take, prog_done, cand_valid, cand_read;
  logic [NUM_DIES-1:0] cand_take, issued, cancel, ev_valid, rt_valid, rt_ready;
  logic [NUM_DIES-1:0] cut_valid, cut_take, die_idle, rel_valid, rel_take;
  logic [NUM_DIES-1:0] res_pri, res_defer;
  logic         [NUM_DIES-1:0][   N_ENT-1:0] ent_rd_hold;
  idn_res_rel_t [NUM_DIES-1:0]               rel;
  logic         [NUM_DIES-1:0][IDN_SECT_W:0] res_cnt;
  idn_tag_t     [NUM_DIES-1:0][   N_ENT-1:0] ent_tag;
  logic [NUM_DIES-1:0][N_ENT-1:0] ent_prog_q, ent_prog_ok, ent_prog_ab;
  logic [NUM_DIES-1:0][N_ENT-1:0] ent_prog_old, ent_prog_pend, ent_cbr_ok;
  logic [NUM_DIES-1:0] prog_old_cb, cbr_cut, cbr_done, cb_hit, cbf_valid, cbf_take;
  logic [NUM_DIES-1:0] prog_head_cb, cb_wait;
  logic [NUM_DIES-1:0][IDN_DIE_W-1:0] prog_old_sdie;
  logic [NUM_DIES-1:0][EW-1:0] prog_old_sent;
  logic [EW-1:0] cbr_cut_ent, cbr_done_ent;
  sch_cbf_t [NUM_DIES-1:0] cbf;
  logic [NUM_DIES-1:0] prog_act;
  logic [NUM_DIES-1:0][N_ENT-1:0][IDN_SECT_W:0] ent_cnt;
  sch_cand_t [NUM_DIES-1:0] cand;
  sch_cut_t [NUM_DIES-1:0] cut;
  logic [EW-1:0] prog_take_ent, prog_done_ent;
  sch_rt_t rt_give;
  logic [CFG.NUM_CH-1:0] chan_tmo, chan_rst_done;

  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_chev
    assign chan_tmo[c]      = op_ev_valid_i[c] && (op_ev_i[c].ev == IDN_EV_TIMEOUT);
    assign chan_rst_done[c] = op_ev_valid_i[c] && (op_ev_i[c].ev == IDN_EV_RESET_DONE);
  end

  // ---------------------------------------------------------------------------------------
  // Insert. Each die engine registers the command of its die and inserts it in the next
  // cycle, so the block CAM compares of all dies start from their own insert register, not
  // from cmd_i (one cycle more insert latency). A copyback's read entry is loaded into the
  // source die's register in the acceptance cycle (the command as it arrives, kind COPYBACK:
  // the CAM compares it as a read, the entry stores kind read) and inserted in the next
  // cycle; its program entry (destination block, page and t, kind program) is loaded into
  // the destination die's register in that next cycle, in which the front end presents no
  // command (asserted), and inserted one cycle later. The program entry names its read
  // entry (source die, the entry index the source die's insert takes in the cycle it loads).
  // An abort of the tag in any cycle from the acceptance to the insert marks the entry: the
  // load carries the aborts seen before its register, the die compares the insert cycle's.
  // ---------------------------------------------------------------------------------------
  logic cmd_cb, cbi_v_q, cbi_ab_q, ins_cb, ins_ab;
  idn_cmd_t cbi_cmd_q, ins_cmd;
  logic [DW-1:0] cbi_die_q, cbi_sdie_q;
  logic [EW-1:0] ins_sent;
  logic [NUM_DIES-1:0][EW-1:0] ins_idx;

  assign cmd_cb = cmd_valid_i && (cmd_i.kind == IDN_NOP_COPYBACK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbi_v_q    <= 1'b0;
      cbi_ab_q   <= 1'b0;
      cbi_die_q  <= '0;
      cbi_sdie_q <= '0;
    end else begin
      cbi_v_q  <= cmd_cb;
      // An abort of the copyback's tag in its acceptance cycle marks its program entry too.
      cbi_ab_q <= cmd_cb && abort_valid_i && (abort_tag_i == cmd_i.tag);
      if (cmd_cb) begin
        cbi_die_q  <= DW'(cmd_i.dst_die);
        cbi_sdie_q <= DW'(cmd_i.die);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_cb) begin
      cbi_cmd_q       <= cmd_i;
      cbi_cmd_q.kind  <= IDN_NOP_PROGRAM;
      cbi_cmd_q.block <= cmd_i.dst_block;
      cbi_cmd_q.page  <= cmd_i.dst_page;
      cbi_cmd_q.t     <= cmd_i.dst_t;
    end
  end

  // The load of the dies' insert registers (a multiplexer with a registered select). The
  // read entry is inserted in the cycle the program entry loads: its index then.
  assign ins_cmd  = cbi_v_q ? cbi_cmd_q : cmd_i;
  assign ins_cb   = cbi_v_q || cmd_cb;
  assign ins_ab   = (abort_valid_i && (abort_tag_i == ins_cmd.tag)) || (cbi_v_q && cbi_ab_q);
  assign ins_sent = ins_idx[cbi_sdie_q];

  // Copyback outcome, registered: it acts on the entries in the next cycle.
  logic         cbo_v_q;
  idn_cb_done_t cbo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbo_v_q <= 1'b0;
      cbo_q   <= '0;
    end else begin
      cbo_v_q <= cb_valid_i;
      if (cb_valid_i) begin
        cbo_q <= cb_i;
      end
    end
  end

  assign cb_ready_o = 1'b1;

  // Channels in reset (for the copyback wait check of the die engines' assertions).
  logic [CFG.NUM_CH-1:0] ch_rst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ch_rst_q <= '0;
    end else begin
      ch_rst_q <= (ch_rst_q | chan_tmo) & ~chan_rst_done;
    end
  end


  for (genvar d = 0; d < NUM_DIES; d++) begin : g_die
    localparam int unsigned CH = d / DPC;
    localparam int unsigned LD = d % DPC;

    assign ins_valid[d] = cbi_v_q ? (32'(cbi_die_q) == d) : (cmd_valid_i && (32'(cmd_i.die) == d));
    assign ev_valid[d]  = op_ev_valid_i[CH] && (32'(op_ev_i[CH].ldie) == LD) &&
                          (op_ev_i[CH].ev != IDN_EV_RESET_DONE);

    idn_sched_die #(
        .CFG       (CFG),
        .LIVE_BOUND(LIVE_BOUND),
        .CB_BOUND  (CB_BOUND)
    ) u_die (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .ctl_i             (ctl_i),
        .ins_valid_i       (ins_valid[d]),
        .ins_cmd_i         (ins_cmd),
        .ins_cb_i          (ins_cb),
        .ins_cbp_i         (cbi_v_q),
        .ins_ab_i          (ins_ab),
        .ins_sent_i        (ins_sent),
        .ins_cbsd_i        (cmd_cb && (cmd_i.dst_die == cmd_i.die)),
        .ins_idx_o         (ins_idx[d]),
        .credit_o          (credit[d]),
        .ent_tag_o         (ent_tag[d]),
        .ent_cnt_o         (ent_cnt[d]),
        .ent_prog_q_o      (ent_prog_q[d]),
        .ent_prog_ok_o     (ent_prog_ok[d]),
        .ent_prog_ab_o     (ent_prog_ab[d]),
        .ent_prog_old_o    (ent_prog_old[d]),
        .ent_prog_pend_o   (ent_prog_pend[d]),
        .prog_act_o        (prog_act[d]),
        .ent_rd_hold_o     (ent_rd_hold[d]),
        .ent_cbr_ok_o      (ent_cbr_ok[d]),
        .prog_old_cb_o     (prog_old_cb[d]),
        .prog_head_cb_o    (prog_head_cb[d]),
        .cb_wait_i         (cb_wait[d]),
        .prog_old_sdie_o   (prog_old_sdie[d]),
        .prog_old_sent_o   (prog_old_sent[d]),
        .cbr_cut_i         (cbr_cut[d]),
        .cbr_cut_ent_i     (cbr_cut_ent),
        .cbr_done_i        (cbr_done[d]),
        .cbr_done_ent_i    (cbr_done_ent),
        .prog_take_i       (prog_take[d]),
        .prog_take_ent_i   (prog_take_ent),
        .prog_done_i       (prog_done[d]),
        .prog_done_ent_i   (prog_done_ent),
        .res_valid_o       (res_valid[d]),
        .res_rt_o          (res_rt[d]),
        .res_cnt_o         (res_cnt[d]),
        .res_defer_i       (res_defer[d]),
        .res_take_i        (res_take[d]),
        .res_done_i        (res_done[d]),
        .res_head_i        (res_head),
        .prog_ready_valid_i(prog_ready_valid_i),
        .prog_ready_tag_i  (prog_ready_tag_i),
        .prog_ready_err_i  (prog_ready_err_i),
        .cb_valid_i        (cbo_v_q),
        .cb_i              (cbo_q),
        .cb_hit_o          (cb_hit[d]),
        .cbf_valid_o       (cbf_valid[d]),
        .cbf_o             (cbf[d]),
        .cbf_take_i        (cbf_take[d]),
        .ch_rst_i          (ch_rst_q),
        .cand_valid_o      (cand_valid[d]),
        .cand_read_o       (cand_read[d]),
        .cand_o            (cand[d]),
        .cand_take_i       (cand_take[d]),
        .issued_i          (issued[d]),
        .cancel_i          (cancel[d]),
        .ev_valid_i        (ev_valid[d]),
        .ev_i              (op_ev_i[CH]),
        .chan_tmo_i        (chan_tmo[CH]),
        .chan_rst_done_i   (chan_rst_done[CH]),
        .rt_valid_i        (rt_valid[d]),
        .rt_ready_o        (rt_ready[d]),
        .rt_i              (rt_give),
        .abort_valid_i     (abort_valid_i),
        .abort_tag_i       (abort_tag_i),
        .cut_valid_o       (cut_valid[d]),
        .cut_ready_i       (cut_take[d]),
        .cut_o             (cut[d]),
        .rel_valid_o       (rel_valid[d]),
        .rel_ready_i       (rel_take[d]),
        .rel_o             (rel[d]),
        .idle_o            (die_idle[d])
    );
  end

  assign cmd_credit_o = credit;

  // ---------------------------------------------------------------------------------------
  // Reservations and program fetches
  // ---------------------------------------------------------------------------------------
  logic fetch_valid, fetch_ready;
  idn_tag_t  fetch_tag;
  idn_slot_t fetch_head;

  idn_sched_res #(
      .CFG(CFG)
  ) u_res (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ent_tag_i      (ent_tag),
      .ent_cnt_i      (ent_cnt),
      .ent_prog_q_i   (ent_prog_q),
      .ent_prog_ok_i  (ent_prog_ok),
      .ent_prog_ab_i  (ent_prog_ab),
      .ent_prog_old_i (ent_prog_old),
      .ent_prog_pend_i(ent_prog_pend),
      .prog_act_i     (prog_act),
      .ent_cbr_ok_i   (ent_cbr_ok),
      .prog_old_cb_i  (prog_old_cb),
      .prog_head_cb_i (prog_head_cb),
      .cb_wait_o      (cb_wait),
      .prog_old_sdie_i(prog_old_sdie),
      .prog_old_sent_i(prog_old_sent),
      .cbr_cut_o      (cbr_cut),
      .cbr_done_o     (cbr_done),
      .cbr_cut_ent_o  (cbr_cut_ent),
      .cbr_done_ent_o (cbr_done_ent),
      .cb_head_valid_o(cb_head_wr),
      .cb_head_tag_o  (cb_head_tag),
      .rd_valid_i     (res_valid),
      .rd_cnt_i       (res_cnt),
      .rd_pri_i       (res_pri),
      .rd_rt_i        (res_rt),
      .rd_defer_o     (res_defer),
      .rd_take_o      (res_take),
      .rd_done_o      (res_done),
      .prog_take_o    (prog_take),
      .prog_take_ent_o(prog_take_ent),
      .prog_done_o    (prog_done),
      .prog_done_ent_o(prog_done_ent),
      .head_o         (res_head),
      .res_req_o      (res_req_o),
      .res_req_valid_o(res_req_valid_o),
      .res_req_ready_i(res_req_ready_i),
      .res_rsp_i      (res_rsp_i),
      .res_rsp_valid_i(res_rsp_valid_i),
      .res_rsp_ready_o(res_rsp_ready_o),
      .buf_free_i     (buf_free_i),
      .buf_prog_room_i(buf_prog_room_i),
      .fetch_valid_o  (fetch_valid),
      .fetch_ready_i  (fetch_ready),
      .fetch_tag_o    (fetch_tag),
      .fetch_head_o   (fetch_head)
  );

  // Channel share of the read reservations: a read data output ends with the DATA_DONE of a
  // read; a timeout or reset ends whatever output was running.
  logic [CFG.NUM_CH-1:0] xfer_end;
  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_xfer_end
    assign xfer_end[c] = op_ev_valid_i[c] && (((op_ev_i[c].ev == IDN_EV_DATA_DONE) &&
                                              (op_ev_i[c].kind == IDN_NOP_READ)) ||
                                             (op_ev_i[c].ev == IDN_EV_TIMEOUT) ||
                                             (op_ev_i[c].ev == IDN_EV_RESET_DONE));
  end

  idn_sched_share #(
      .CFG(CFG)
  ) u_share (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ent_hold_i(ent_rd_hold),
      .ent_cnt_i (ent_cnt),
      .land_i    (land_i),
      .xfer_end_i(xfer_end),
      .rd_cnt_i  (res_cnt),
      .rd_take_i (res_take),
      .pri_o     (res_pri)
  );

  // Program fetch sender: granted programs and pending copyback fetches, completed from the
  // command store.
  idn_sched_pf #(
      .CFG(CFG)
  ) u_pf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_valid_i     (fetch_valid),
      .fetch_ready_o     (fetch_ready),
      .fetch_tag_i       (fetch_tag),
      .fetch_head_i      (fetch_head),
      .cbf_valid_i       (cbf_valid),
      .cbf_i             (cbf),
      .cbf_take_o        (cbf_take),
      .ram_req_o         (ram_req[R_FETCH]),
      .ram_tag_o         (ram_tag[R_FETCH]),
      .ram_gnt_i         (ram_gnt[R_FETCH]),
      .ram_data_i        (ram_data),
      .prog_fetch_o      (prog_fetch_o),
      .prog_fetch_valid_o(prog_fetch_valid_o),
      .prog_fetch_ready_i(prog_fetch_ready_i)
  );

  // ---------------------------------------------------------------------------------------
  // Chain releases: round-robin over the dies into one output register
  // ---------------------------------------------------------------------------------------
  logic         [NUM_DIES-1:0] rel_gnt;
  logic         [      DW-1:0] rel_idx;
  logic                        rel_out_q;
  idn_res_rel_t                rel_out_d;
  logic                        rel_load;

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_rel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rel_valid & {NUM_DIES{!rel_out_q}}),
      .gnt_o    (rel_gnt),
      .gnt_idx_o(rel_idx),
      .ack_i    (rel_load),
      .lock_i   (1'b0)
  );

  assign rel_load  = rel_gnt != '0;
  assign rel_take  = rel_gnt;
  assign rel_out_d = rel[rel_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_out_q <= 1'b0;
    end else if (rel_load) begin
      rel_out_q <= 1'b1;
    end else if (res_rel_ready_i) begin
      rel_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_load) begin
      res_rel_o <= rel_out_d;
    end
  end

  assign res_rel_valid_o = rel_out_q;

  // ---------------------------------------------------------------------------------------
  // Retry requests: queued per die, completed from the command store, handed to the die
  // ---------------------------------------------------------------------------------------
  idn_sched_rtq #(
      .CFG(CFG)
  ) u_rtq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_tag_i    (TW'(cmd_i.tag)),
      .cmd_die_i    (DW'(cmd_i.die)),
      .retry_i      (retry_i),
      .retry_valid_i(retry_valid_i),
      .retry_ready_o(retry_ready_o),
      .ram_req_o    (ram_req[R_RETRY]),
      .ram_tag_o    (ram_tag[R_RETRY]),
      .ram_gnt_i    (ram_gnt[R_RETRY]),
      .ram_data_i   (ram_data),
      .ram_head_i   (ram_head),
      .rt_valid_o   (rt_valid),
      .rt_ready_i   (rt_ready),
      .rt_o         (rt_give)
  );

  // ---------------------------------------------------------------------------------------
  // Operation builder and event path
  // ---------------------------------------------------------------------------------------
  idn_sched_bld #(
      .CFG(CFG)
  ) u_bld (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_valid_i   (cand_valid),
      .cand_read_i    (cand_read),
      .cand_i         (cand),
      .seq_room_i     (seq_room_i),
      .cand_take_o    (cand_take),
      .issued_o       (issued),
      .cancel_o       (cancel),
      .chan_tmo_i     (chan_tmo),
      .chan_rst_done_i(chan_rst_done),
      .ram_req_o      (ram_req[R_BLD]),
      .ram_tag_o      (ram_tag[R_BLD]),
      .ram_gnt_i      (ram_gnt[R_BLD]),
      .ram_data_i     (ram_data),
      .op_o           (op_o),
      .op_valid_o     (op_valid_o),
      .op_ready_i     (op_ready_i)
  );

  idn_sched_evq #(
      .CFG(CFG)
  ) u_evq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_ev_i       (op_ev_i),
      .op_ev_valid_i (op_ev_valid_i),
      .cut_valid_i   (cut_valid),
      .cut_i         (cut),
      .cut_take_o    (cut_take),
      .rec_ev_o      (rec_ev_o),
      .rec_ev_valid_o(rec_ev_valid_o),
      .rec_ev_ready_i(rec_ev_ready_i)
  );

  logic unused;
  assign unused = ^{die_idle, cb_hit};

`ifndef SYNTHESIS
  // Copyback: the outcome port is always ready, the front end presents no command in the
  // cycle after a copyback (its program entry is inserted then), every outcome finds its
  // program entry in CB_WAIT, and the fetch of a copyback names its tag.
  a_cb_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cb_ready_o);
  a_cb_no_cmd_after :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cbi_v_q |-> !cmd_valid_i);
  a_cb_outcome_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cbo_v_q |-> (cb_hit != '0))
  else
    $error("idn_sched: copyback outcome for tag %0d finds no program entry in CB_WAIT", cbo_q.tag);
  a_cb_insert_die :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_cb |-> (32'(cmd_i.dst_die) < NUM_DIES));
  a_cmd_die_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> (32'(cmd_i.die) < NUM_DIES));
  // The command store is addressed by tag: every tag is below NUM_TAGS.
  a_cmd_tag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> (32'(cmd_i.tag) < CFG.NUM_TAGS));
  a_res_rel_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_rel_valid_o && !res_rel_ready_i |=> res_rel_valid_o && $stable(
      res_rel_o
  ));
  // The chain release of a timed-out read assumes that a read times out only in its busy
  // phase, before any sector lands (the sequencer's timeout covers the busy phase only).
  // Checked at the sequencer boundary, per channel: the DATA_DONE of a read never follows
  // its own TIMEOUT (up to the RESET_DONE; the sequencer reports the DATA_DONE of every read
  // whose data output ran before it flushes), and a read's TIMEOUT never follows its own
  // DATA_DONE. A read is named by die, tag, retry and retry_idx.
  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_tmo_busy
    typedef struct packed {
      logic [IDN_LDIE_W-1:0]  ldie;
      idn_tag_t               tag;
      logic                   retry;
      logic [IDN_RETRY_W-1:0] retry_idx;
    } rd_id_t;
    localparam int unsigned NLD = 1 << IDN_LDIE_W;
    rd_id_t                  ev_id;
    rd_id_t                  tmo_id_q;  // the read that timed out
    logic                    tmo_v_q;  // ... until the RESET_DONE
    logic   [       NLD-1:0] dd_v_q;  // per die: a read's DATA_DONE seen, no end yet
    rd_id_t [       NLD-1:0] dd_id_q;
    logic                    ev_rd;
    logic   [IDN_LDIE_W-1:0] ev_ld;
    assign ev_ld = op_ev_i[c].ldie;
    assign ev_id = '{
            ldie: ev_ld,
            tag: op_ev_i[c].tag[0],
            retry: op_ev_i[c].retry,
            retry_idx: op_ev_i[c].retry_idx
        };
    assign ev_rd = op_ev_valid_i[c] && (op_ev_i[c].kind == IDN_NOP_READ);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tmo_v_q <= 1'b0;
        dd_v_q  <= '0;
      end else if (op_ev_valid_i[c] && (op_ev_i[c].ev == IDN_EV_RESET_DONE)) begin
        tmo_v_q <= 1'b0;
        dd_v_q  <= '0;
      end else if (ev_rd && (op_ev_i[c].ev == IDN_EV_TIMEOUT)) begin
        tmo_v_q <= 1'b1;
      end else if (ev_rd && (op_ev_i[c].ev == IDN_EV_DATA_DONE)) begin
        dd_v_q[ev_ld] <= 1'b1;
      end else if (ev_rd && (op_ev_i[c].ev == IDN_EV_OP_DONE) && (dd_id_q[ev_ld] == ev_id)) begin
        dd_v_q[ev_ld] <= 1'b0;
      end
    end
    always_ff @(posedge clk_i) begin
      if (ev_rd && (op_ev_i[c].ev == IDN_EV_TIMEOUT)) begin
        tmo_id_q <= ev_id;
      end
      if (ev_rd && (op_ev_i[c].ev == IDN_EV_DATA_DONE)) begin
        dd_id_q[ev_ld] <= ev_id;
      end
    end
    a_no_data_after_tmo :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_rd && (op_ev_i[c].ev == IDN_EV_DATA_DONE) |-> !(tmo_v_q && (tmo_id_q == ev_id)))
    else
      $error(
          "idn_sched: DATA_DONE of a read after its TIMEOUT (channel %0d, tag %0d)", c, ev_id.tag
      );
    a_no_tmo_after_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_rd && (op_ev_i[c].ev == IDN_EV_TIMEOUT) |-> !(dd_v_q[ev_ld] && (dd_id_q[ev_ld] == ev_id)))
    else
      $error(
          "idn_sched: TIMEOUT of a read after its DATA_DONE (channel %0d, tag %0d)", c, ev_id.tag
      );
  end
  for (genvar d = 0; d < NUM_DIES; d++) begin : g_cred
    // The front end never has more than DIE_Q_DEPTH commands of a die unanswered.
    int unsigned outstanding_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= 0;
      end else begin
        outstanding_q <= outstanding_q + 32'(ins_valid[d]) - 32'(credit[d]);
      end
    end
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= CFG.DIE_Q_DEPTH);
  end
`endif

endmodule
