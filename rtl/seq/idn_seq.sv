// idn_seq: channel sequencer.
// Function: accepts NAND operations for the dies of one channel (one running, one pending
//   and one suspended operation per die; the row address and the sector area size are
//   derived once at intake), arbitrates the dies' bus jobs onto one bus engine so that
//   commands and data of one die run while others are busy, walks sector positions and
//   slot chains for data transfers, frees each program slot once the PHY adapter has read
//   its last word from the buffer, times out every wait for a die (busy phases, the R/B#
//   wait inside a two-plane start) and then resets the channel (FFh to every die, T_RST,
//   RESET_DONE; the slots of programs flushed before their data input are freed by
//   free-only walks first), and emits the operation events.
// Submodules: die contexts (idn_seq_die), job arbitration (idn_seq_arb), channel reset
//   (idn_seq_rst), bus engine (idn_seq_bus), sector walker (idn_seq_walk), slot frees
//   (idn_seq_free).
// Latency: an operation for an idle die reaches the bus 3 cycles after acceptance (plus
//   CE# switching and timing waits).
// Handshakes: op_i valid/ready (ready depends on the target die's pending register);
//   events are pulses (an internal queue serializes them); next-slot lookups and frees
//   valid/ready; receive credits against the PHY adapter's receive FIFO.
module idn_seq #(
    parameter  idn_pkg::idn_cfg_t CFG      = idn_pkg::IDN_CFG_DATACENTER,
    parameter  int unsigned       CH       = 0,
    parameter  int unsigned       RX_DEPTH = 16,
    localparam int unsigned       B        = CFG.PHY_BEATS,
    localparam int unsigned       D        = CFG.DIES_PER_CH
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  idn_pkg::idn_ctl_t                                          ctl_i,
    input  logic                                                       abort_valid_i,
    input  idn_pkg::idn_tag_t                                          abort_tag_i,
    // Operations from the die scheduler, events back
    input  idn_pkg::idn_op_t                                           op_i,
    input  logic                                                       op_valid_i,
    output logic                                                       op_ready_o,
    // Per die: the die's pending register is free (an operation for it is taken at once)
    output logic                        [    CFG.DIES_PER_CH-1:0]      die_room_o,
    output idn_pkg::idn_op_ev_t                                        op_ev_o,
    output logic                                                       op_ev_valid_o,
    // Next-slot lookup and program slot frees
    output idn_pkg::idn_slot_t                                         nxt_slot_o,
    output logic                                                       nxt_valid_o,
    input  logic                                                       nxt_ready_i,
    input  idn_pkg::idn_slot_t                                         nxt_rsp_i,
    input  logic                                                       nxt_rsp_valid_i,
    output idn_pkg::idn_free_req_t                                     free_o,
    output logic                                                       free_valid_o,
    input  logic                                                       free_ready_i,
    // Bus cycle towards the PHY adapter
    output logic                                                       bus_ce_en_o,
    output logic                        [idn_pkg::IDN_LDIE_W-1:0]      bus_ce_die_o,
    output logic                                                       bus_cle_o,
    output logic                                                       bus_ale_o,
    output logic                        [                  B-1:0]      bus_we_o,
    output logic                        [                  B-1:0]      bus_re_o,
    output logic                        [                  B-1:0][7:0] bus_dq_o,
    output logic                                                       bus_dqs_oe_o,
    output logic                                                       bus_rx_seq_o,
    output logic                                                       bus_rx_first_o,
    output logic                                                       bus_rx_last_o,
    // PHY adapter receive side
    input  logic                                                       rxs_valid_i,
    input  logic                        [                  B-1:0][7:0] rxs_dq_i,
    input  logic                                                       rx_credit_i,
    input  logic                                                       rx_busy_i,
    output logic                                                       cut_o,
    output idn_chan_pkg::idn_chan_rxd_t                                rxd_o,
    output logic                                                       rxd_valid_o,
    input  logic                                                       rxd_ready_i,
    // PHY adapter transmit side
    output idn_chan_pkg::idn_chan_txd_t                                txd_o,
    output logic                                                       txd_valid_o,
    input  logic                                                       txd_ready_i,
    input  logic                                                       txq_valid_i,
    output logic                                                       txq_ready_o,
    input  logic                        [                  B-1:0][7:0] txq_dq_i,
    input  logic                        [                  B-1:0]      txq_be_i,
    input  logic                                                       txq_last_i,
    input  logic                                                       txq_jump_i,
    input  idn_chan_pkg::idn_chan_col_t                                txq_col_i,
    // Program slot read whole by the PHY adapter (pulse, in descriptor order)
    input  logic                                                       txr_valid_i,
    input  idn_pkg::idn_slot_t                                         txr_slot_i,
    // Synchronized R/B# (1: ready)
    input  logic                        [                  D-1:0]      rb_i,
    // Operation accepted (tags that start on this channel)
    output logic                                                       op_new_valid_o,
    output idn_pkg::idn_tag_t           [                    1:0]      op_new_tag_o
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned IW = (D > 1) ? $clog2(D) : 1;
  localparam int unsigned EVQ_DEPTH = 4;

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_seq: illegal configuration");
  end
  if (D > (1 << IDN_LDIE_W)) begin : g_check_dies
    $fatal(1, "idn_seq: too many dies per channel");
  end
  if (CH >= CFG.NUM_CH) begin : g_check_ch
    $fatal(1, "idn_seq: channel index out of range");
  end
  if (SPP * idn_area_bytes(CFG, CFG.T_MAX) >= (1 << CH_COL_W)) begin : g_check_col
    $fatal(1, "idn_seq: page with spare area exceeds the column address");
  end
  if (idn_area_bytes(CFG, CFG.T_MAX) >= (1 << CH_AREA_W)) begin : g_check_area
    $fatal(1, "idn_seq: sector area exceeds its counter");
  end

  // ---------------------------------------------------------------------------------------
  // Operation intake: row address per plane, sector area size
  // ---------------------------------------------------------------------------------------
  idn_chan_op_t                  cop_in;
  logic         [         D-1:0] pend_full;
  logic         [         D-1:0] die_push;
  logic                          rc_busy;
  logic         [        IW-1:0] op_die;
  logic         [           3:0] pb;
  logic         [IDN_PAGE_W-1:0] page_m;

  assign op_die = IW'(op_i.ldie);
  assign pb     = ctl_i.page_bits;
  assign page_m = op_i.page & ~({IDN_PAGE_W{1'b1}} << pb);

  // row = (block << (PB + 1)) | (plane << PB) | page, within the three row address bytes.
  always_comb begin
    logic [CH_ROW_W-1:0] blk_sh;
    cop_in    = '0;
    cop_in.op = op_i;
    blk_sh    = CH_ROW_W'(op_i.block) << (pb + 5'd1);
    for (int unsigned p = 0; p < 2; p++) begin
      cop_in.row[p] = blk_sh | (CH_ROW_W'(p) << pb) | CH_ROW_W'(page_m);
    end
    cop_in.area = idn_chan_area(CFG, op_i.t);
  end

  assign op_ready_o     = !rc_busy && !pend_full[op_die];
  assign die_room_o     = ~pend_full;
  assign op_new_valid_o = op_valid_i && op_ready_o;
  assign op_new_tag_o   = op_i.tag;

  always_comb begin
    die_push = '0;
    die_push[op_die] = op_valid_i && op_ready_o;
  end

  // ---------------------------------------------------------------------------------------
  // Die contexts
  // ---------------------------------------------------------------------------------------
  logic           [ D-1:0] req_valid;
  idn_chan_job_t  [ D-1:0] req;
  logic           [ D-1:0] req_long;
  logic           [ D-1:0] grant;
  logic           [IW-1:0] sel;
  idn_chan_jres_t          jres;
  logic                    jres_valid;
  idn_op_ev_t     [ D-1:0] dev;
  logic           [ D-1:0] dev_valid;
  logic           [ D-1:0] dev_ready;
  logic           [ D-1:0] tmo;
  idn_op_t        [ D-1:0] cur_op;
  logic                    flush;
  logic                    bus_idle;
  logic                    bus_ins_open;
  logic                    bus_out_run;
  logic                    bus_ins_start_ok;
  logic           [ D-1:0] bus_ins_pdone;
  logic           [ D-1:0] req_ins;
  logic           [ D-1:0] req_poll;
  logic           [ D-1:0] data_ev;
  logic           [ D-1:0] bus_rb_wait;
  logic           [ D-1:0] fl_cur;
  logic           [ D-1:0] fl_pend;
  idn_op_t        [ D-1:0] pend_op;

  for (genvar d = 0; d < D; d++) begin : g_die
    idn_seq_die #(
        .CFG (CFG),
        .LDIE(d)
    ) u_die (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctl_i        (ctl_i),
        .flush_i      (flush),
        .op_valid_i   (die_push[d]),
        .op_i         (cop_in),
        .pend_full_o  (pend_full[d]),
        .req_valid_o  (req_valid[d]),
        .req_o        (req[d]),
        .grant_i      (grant[d]),
        .jres_valid_i (jres_valid && (jres.ldie == IDN_LDIE_W'(d)) && (jres.jk != CH_JOB_RESET)),
        .jres_i       (jres),
        .rb_i         (rb_i[d]),
        .watch_i      (bus_out_run),
        .jw_i         (bus_rb_wait[d]),
        .abort_valid_i(abort_valid_i),
        .abort_tag_i  (abort_tag_i),
        .ev_o         (dev[d]),
        .ev_valid_o   (dev_valid[d]),
        .ev_ready_i   (dev_ready[d]),
        .tmo_o        (tmo[d]),
        .cur_op_o     (cur_op[d]),
        .data_ev_o    (data_ev[d]),
        .fl_cur_o     (fl_cur[d]),
        .fl_pend_o    (fl_pend[d]),
        .pend_op_o    (pend_op[d])
    );
    assign req_long[d] = (req[d].jk == CH_JOB_XFER);
    // Jobs the bus engine may insert between two sectors of another die's data output:
    // status polls, read starts (also 31h of a cache read) without the set features prefix
    // of a retry, and the short starts (erase, reset, get and set features). Not the cache
    // read end 3Fh: its die can output only after the running output anyway, and its cache
    // move is short. Not a program start: its data input holds the bus for a page.
    assign req_ins[d]  = idn_chan_ins_job(req[d]);
    assign req_poll[d] = (req[d].jk == CH_JOB_POLL);
  end

  // ---------------------------------------------------------------------------------------
  // Job arbitration and channel reset
  // ---------------------------------------------------------------------------------------
  logic                  ins_req;
  logic                  ins_poll;
  logic                  rc_ff;  // channel reset: the FFh job of die rc_die is due
  logic         [IW-1:0] rc_die;
  idn_op_ev_t            rc_ev;
  logic                  rc_ev_valid;
  logic                  rc_ev_ready;
  logic                  wk_busy;
  logic                  pf_start;
  idn_chan_op_t          pf_cop;
  logic                  fq_empty;

  idn_seq_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .t_rhw_i           (ctl_i.tim[IDN_TIM_RHW]),
      .req_valid_i       (req_valid),
      .req_long_i        (req_long),
      .req_ins_i         (req_ins),
      .req_poll_i        (req_poll),
      .rc_busy_i         (rc_busy),
      .bus_idle_i        (bus_idle),
      .bus_ins_open_i    (bus_ins_open),
      .bus_ins_start_ok_i(bus_ins_start_ok),
      .bus_ins_pdone_i   (bus_ins_pdone),
      .xfer_end_i        (jres_valid && (jres.jk == CH_JOB_XFER)),
      .grant_o           (grant),
      .sel_o             (sel),
      .ins_req_o         (ins_req),
      .ins_poll_o        (ins_poll)
  );

  idn_seq_rst #(
      .CFG(CFG)
  ) u_rst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .t_rst_i     (ctl_i.tim[IDN_TIM_RST]),
      .tmo_i       (tmo),
      .cur_op_i    (cur_op),
      .pend_op_i   (pend_op),
      .fl_cur_i    (fl_cur),
      .fl_pend_i   (fl_pend),
      .data_ev_i   (data_ev),
      .busy_o      (rc_busy),
      .flush_o     (flush),
      .bus_idle_i  (bus_idle),
      .jres_valid_i(jres_valid),
      .jres_reset_i(jres_valid && (jres.jk == CH_JOB_RESET)),
      .ff_valid_o  (rc_ff),
      .ff_die_o    (rc_die),
      .wk_busy_i   (wk_busy),
      .fo_start_o  (pf_start),
      .fo_cop_o    (pf_cop),
      .fq_empty_i  (fq_empty),
      .ev_o        (rc_ev),
      .ev_valid_o  (rc_ev_valid),
      .ev_ready_i  (rc_ev_ready)
  );

  // ---------------------------------------------------------------------------------------
  // Bus engine, sector walker, receive credits
  // ---------------------------------------------------------------------------------------
  idn_chan_job_t                          job;
  logic                                   job_valid;
  logic                                   job_ready;
  logic                                   wk_start;
  logic                                   wk_prog;
  idn_chan_op_t                           wk_cop;
  logic                                   bwk_start;
  logic                                   bwk_prog;
  idn_chan_op_t                           bwk_cop;
  logic                                   fpush_rel;
  idn_chan_wd_t                           wd;
  logic                                   wd_valid;
  logic                                   wd_ready;
  logic                                   release_v;
  logic          [          IDN_SECT_W:0] release_cnt;
  logic                                   cr_avail;
  logic                                   cr_take;
  logic          [$clog2(RX_DEPTH+1)-1:0] cr_cnt;
  idn_slot_t                              fpush_slot;
  logic                                   fpush_valid;
  logic                                   fpush_ready;

  always_comb begin
    job       = req[sel];
    job_valid = |grant;
    if (rc_ff) begin
      job       = '0;
      job.jk    = CH_JOB_RESET;
      job.ldie  = IDN_LDIE_W'(rc_die);
      job_valid = bus_idle;
    end
  end

  idn_seq_bus #(
      .CFG(CFG)
  ) u_bus (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctl_i         (ctl_i),
      .job_i         (job),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .jres_o        (jres),
      .jres_valid_o  (jres_valid),
      .idle_o        (bus_idle),
      .ins_open_o    (bus_ins_open),
      .out_run_o     (bus_out_run),
      .ins_start_ok_o(bus_ins_start_ok),
      .ins_pdone_o   (bus_ins_pdone),
      .ins_req_i     (ins_req),
      .ins_poll_i    (ins_poll),
      .wk_start_o    (bwk_start),
      .wk_prog_o     (bwk_prog),
      .wk_cop_o      (bwk_cop),
      .wk_busy_i     (wk_busy),
      .wd_i          (wd),
      .wd_valid_i    (wd_valid),
      .wd_ready_o    (wd_ready),
      .release_o     (release_v),
      .release_cnt_o (release_cnt),
      .bus_ce_en_o   (bus_ce_en_o),
      .bus_ce_die_o  (bus_ce_die_o),
      .bus_cle_o     (bus_cle_o),
      .bus_ale_o     (bus_ale_o),
      .bus_we_o      (bus_we_o),
      .bus_re_o      (bus_re_o),
      .bus_dq_o      (bus_dq_o),
      .bus_dqs_oe_o  (bus_dqs_oe_o),
      .bus_rx_seq_o  (bus_rx_seq_o),
      .bus_rx_first_o(bus_rx_first_o),
      .bus_rx_last_o (bus_rx_last_o),
      .rxd_o         (rxd_o),
      .rxd_valid_o   (rxd_valid_o),
      .rxd_ready_i   (rxd_ready_i),
      .rxs_valid_i   (rxs_valid_i),
      .rxs_dq_i      (rxs_dq_i),
      .rx_busy_i     (rx_busy_i),
      .cut_o         (cut_o),
      .cr_avail_i    (cr_avail),
      .cr_take_o     (cr_take),
      .txq_valid_i   (txq_valid_i),
      .txq_ready_o   (txq_ready_o),
      .txq_dq_i      (txq_dq_i),
      .txq_be_i      (txq_be_i),
      .txq_last_i    (txq_last_i),
      .txq_jump_i    (txq_jump_i),
      .txq_col_i     (txq_col_i),
      .rb_i          (rb_i),
      .tmo_i         (tmo),
      .rb_wait_o     (bus_rb_wait),
      .abort_valid_i (abort_valid_i),
      .abort_tag_i   (abort_tag_i)
  );

  // The bus engine starts no walk between the flush and RESET_DONE.
  assign wk_start = bwk_start || pf_start;
  assign wk_prog  = bwk_prog || pf_start;
  assign wk_cop   = pf_start ? pf_cop : bwk_cop;

  idn_seq_walk #(
      .CFG(CFG),
      .CH (CH)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (wk_start),
      .prog_i         (wk_prog),
      .fonly_i        (pf_start),
      .cop_i          (wk_cop),
      .scr_en_i       (ctl_i.scr_en),
      .wcol_en_i      (ctl_i.opt[IDN_OPT_CHG_WCOL].en),
      .busy_o         (wk_busy),
      .wd_o           (wd),
      .wd_valid_o     (wd_valid),
      .wd_ready_i     (wd_ready),
      .txd_o          (txd_o),
      .txd_valid_o    (txd_valid_o),
      .txd_ready_i    (txd_ready_i),
      .nxt_slot_o     (nxt_slot_o),
      .nxt_valid_o    (nxt_valid_o),
      .nxt_ready_i    (nxt_ready_i),
      .nxt_rsp_i      (nxt_rsp_i),
      .nxt_rsp_valid_i(nxt_rsp_valid_i),
      .fpush_slot_o   (fpush_slot),
      .fpush_valid_o  (fpush_valid),
      .fpush_ready_i  (fpush_ready),
      .fpush_rel_o    (fpush_rel)
  );

  idn_credit_cnt #(
      .MAX    (RX_DEPTH),
      .MAX_RET(1)
  ) u_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (cr_take),
      .has_credit_o(cr_avail),
      .avail_o     (cr_cnt),
      .ret_i       (rx_credit_i)
  );

  // ---------------------------------------------------------------------------------------
  // Program slot frees: queued in walk order, each released once the PHY adapter has read
  // its last word, or at once when a free-only walk queues it.
  // ---------------------------------------------------------------------------------------
  idn_seq_free #(
      .CFG(CFG)
  ) u_free (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fpush_slot_i (fpush_slot),
      .fpush_valid_i(fpush_valid),
      .fpush_ready_o(fpush_ready),
      .fpush_rel_i  (fpush_rel),
      .txr_valid_i  (txr_valid_i),
      .txr_slot_i   (txr_slot_i),
      .free_o       (free_o),
      .free_valid_o (free_valid_o),
      .free_ready_i (free_ready_i),
      .empty_o      (fq_empty),
      .fo_start_i   (pf_start),
      .bwk_start_i  (bwk_start),
      .wk_start_i   (wk_start),
      .wk_prog_i    (wk_prog),
      .wk_busy_i    (wk_busy),
      .start_end_i  (jres_valid && (jres.jk == CH_JOB_START)),
      .release_i    (release_v),
      .release_cnt_i(release_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Events: channel reset first, then the dies in index order, into a short queue that
  // leaves as one pulse per cycle.
  // ---------------------------------------------------------------------------------------
  idn_op_ev_t                           evq_in;
  logic                                 evq_push;
  logic                                 evq_in_ready;
  logic       [$clog2(EVQ_DEPTH+1)-1:0] evq_cnt;

  always_comb begin
    evq_in      = rc_ev;
    evq_push    = rc_ev_valid && evq_in_ready;
    rc_ev_ready = evq_push;
    dev_ready   = '0;
    if (!rc_ev_valid) begin
      for (int i = D - 1; i >= 0; i--) begin
        if (dev_valid[i]) evq_in = dev[i];
      end
      for (int i = 0; i < D; i++) begin
        if (dev_valid[i] && evq_in_ready && !evq_push) begin
          dev_ready[i] = 1'b1;
          evq_push     = 1'b1;
        end
      end
    end
  end

  idn_fifo #(
      .T    (idn_op_ev_t),
      .DEPTH(EVQ_DEPTH)
  ) u_evq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evq_push),
      .in_ready_o (evq_in_ready),
      .in_data_i  (evq_in),
      .out_valid_o(op_ev_valid_o),
      .out_ready_i(1'b1),
      .out_data_o (op_ev_o),
      .count_o    (evq_cnt)
  );

`ifndef SYNTHESIS
  a_op_die_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> 32'(op_i.ldie) < D);
  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i && !op_ready_o |=> op_valid_i && $stable(
      op_i
  ));
  a_job_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid |-> job_ready);
  // The die contexts' job requests are not gated by the flush: no grant while it runs.
  a_no_grant_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> (grant == '0));
  // Every job inserted into a data output is one that may be inserted and its die asks for.
  a_ins_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid && !bus_idle |-> !rc_ff && req_valid[sel] && req_ins[sel] && grant[sel]);
`endif

endmodule
