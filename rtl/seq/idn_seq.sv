// idn_seq: channel sequencer.
// Function: accepts NAND operations for the dies of one channel (one running, one pending
//   and one suspended operation per die; the row address and the sector area size are
//   derived once at intake), arbitrates the dies' bus jobs onto one bus engine so that
//   commands and data of one die run while others are busy, walks sector positions and
//   slot chains for data transfers, frees each program slot once the PHY adapter has read
//   its last word from the buffer, times out busy phases and then resets the channel (FFh
//   to every die, T_RST, RESET_DONE; the slots of programs flushed before their data input
//   are freed by free-only walks first), and emits the operation events.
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
  localparam int unsigned FREE_DEPTH = CFG.PLANES * SPP;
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
  // Die contexts and arbitration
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

  // After a read's data output, the die usually receives its next operation within a few
  // cycles. For T_RHW cycles (the bus cannot carry a write beat sooner anyway) another die's
  // data output is held back, so the next operation's start commands go first and its tR
  // overlaps the following data outputs.
  logic [IDN_TIM_W-1:0]        hold_q;
  logic                        hold;
  logic [        D-1:0]        arb_req;
  logic [        D-1:0]        arb_short;
  logic [        D-1:0]        arb_poll;
  logic [        D-1:0]        arb_in;
  logic                        arb_en;
  logic [        D-1:0]        ins_all;
  logic [        D-1:0]        ins_polls;
  logic [        D-1:0]        ins_oldest;
  logic [        D-1:0]        ins_starts;
  logic [        D-1:0]        pwait;  // poll requests
  logic [        D-1:0]        pwait_q;
  logic [        D-1:0]        parr;  // poll requests raised in this cycle
  logic [        D-1:0][D-1:0] older_q;  // [j][i]: die j's poll request is older than die i's

  assign hold       = (hold_q != '0);
  assign arb_req    = req_valid & ~(req_long &{D{hold}});

  // Job arbitration while the bus engine is idle: status polls first (short, and each ends
  // a finished die's busy phase: a poll is never held behind a program's data input), then
  // start jobs, then data output (dies start their array operations early and fill the bus
  // with data later); within a class the dies take turns. The arbiter sees requests only
  // while a grant can be taken at once (the bus engine accepts in the grant cycle), so no
  // grant is ever held.
  // At a sector boundary of a data output (bus_ins_open, also in the result cycle of an
  // inserted job) the arbiter sees only the jobs that may be inserted (the outputting die
  // requests nothing while its job runs), status polls first: a poll is short and ends a
  // finished die's busy phase, so its die gets its next operation (and its operation's
  // OP_DONE reaches the scheduler) one sector after R/B# instead of after the whole output.
  // The bus engine runs the inserted jobs of one boundary back to back, so every die whose
  // poll is due is polled there, each die once (bus_ins_pdone: a cache program waiting for
  // ARDY, which polls every POLL_INT with R/B# high, cannot hold the output), and then at
  // most one start (bus_ins_start_ok; none before an output's last sector): a start that
  // waits one more boundary adds one sector to an array time of thousands of cycles.
  // The polls of one boundary go oldest request first: a die that has waited longer since
  // its R/B# rose has less of its bound left (one sector's output plus POLL_INT).
  assign arb_en     = bus_idle && !rc_busy;
  assign arb_short  = arb_req & ~req_long;
  assign arb_poll   = arb_req & req_poll;
  assign ins_all    = arb_req & req_ins;
  assign ins_polls  = ins_all & req_poll & ~bus_ins_pdone;
  assign ins_starts = ins_all & ~req_poll;
  always_comb begin
    if (arb_en) arb_in = (arb_poll != '0) ? arb_poll : ((arb_short != '0) ? arb_short : arb_req);
    else if (bus_ins_open && !rc_busy)
      arb_in = (ins_polls != '0) ? ins_oldest : (bus_ins_start_ok ? ins_starts : '0);
    else arb_in = '0;
  end

  // Age order of the poll requests (a D x D matrix, updated when a request is raised;
  // simultaneous ones: the lower die first).
  assign pwait = req_valid & req_poll;
  assign parr  = pwait & ~pwait_q;
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      ins_oldest[i] = ins_polls[i];
      for (int unsigned j = 0; j < D; j++) begin
        if ((j != i) && ins_polls[j] && older_q[j][i]) ins_oldest[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwait_q <= '0;
      older_q <= '0;
    end else begin
      pwait_q <= pwait;
      for (int unsigned i = 0; i < D; i++) begin
        for (int unsigned j = 0; j < D; j++) begin
          if (j == i) older_q[j][i] <= 1'b0;
          else if (parr[i] && parr[j]) older_q[j][i] <= (j < i);
          else if (parr[i]) older_q[j][i] <= 1'b1;
          else if (parr[j]) older_q[j][i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (jres_valid && (jres.jk == CH_JOB_XFER)) begin
      hold_q <= ctl_i.tim[IDN_TIM_RHW];
    end else if (hold) begin
      hold_q <= hold_q - IDN_TIM_W'(1);
    end
  end

  idn_rr_arb #(
      .N(D)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_in),
      .gnt_o    (grant),
      .gnt_idx_o(sel),
      .ack_i    (|grant),
      .lock_i   (1'b0)
  );

  // ---------------------------------------------------------------------------------------
  // Channel reset after a timeout: TIMEOUT event, wait for the bus, flush every context,
  // FFh to each die, wait T_RST, RESET_DONE event.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RC_IDLE,
    RC_TMO_EV,
    RC_DRAIN,
    RC_FF,
    RC_FF_RUN,
    RC_WAIT,
    RC_DONE_EV
  } rcstate_e;

  rcstate_e                   rc_q;
  logic       [       IW-1:0] rc_die_q;  // die that timed out
  logic       [       IW-1:0] rc_cnt_q;  // die being reset
  idn_nop_e                   rc_kind_q;
  logic       [          1:0] rc_pmask_q;
  idn_tag_t   [          1:0] rc_tag_q;
  logic       [IDN_TIM_W-1:0] rc_wait_q;
  logic                       rc_ev_valid;
  logic                       rc_ev_ready;
  idn_op_ev_t                 rc_ev;
  logic       [       IW-1:0] tmo_die;
  logic                       wk_busy;
  logic                       pf_done;

  always_comb begin
    tmo_die = '0;
    for (int i = D - 1; i >= 0; i--) begin
      if (tmo[i]) tmo_die = IW'(i);
    end
  end

  assign rc_busy     = (rc_q != RC_IDLE);
  // The flush also waits for every read whose data output ran to queue its DATA_DONE: a
  // read interrupted by the reset then has no sector in its slots and runs again whole.
  assign flush       = (rc_q == RC_DRAIN) && bus_idle && !wk_busy && (data_ev == '0);
  assign rc_ev_valid = (rc_q == RC_TMO_EV) || (rc_q == RC_DONE_EV);

  always_comb begin
    rc_ev            = '0;
    rc_ev.ev         = (rc_q == RC_TMO_EV) ? IDN_EV_TIMEOUT : IDN_EV_RESET_DONE;
    rc_ev.kind       = rc_kind_q;
    rc_ev.ldie       = IDN_LDIE_W'(rc_die_q);
    rc_ev.plane_mask = rc_pmask_q;
    rc_ev.tag        = rc_tag_q;
    // The timed-out die holds its operation until the flush that follows this event.
    rc_ev.retry      = cur_op[rc_die_q].retry;
    rc_ev.retry_idx  = cur_op[rc_die_q].retry_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_q     <= RC_IDLE;
      rc_cnt_q <= '0;
    end else begin
      unique case (rc_q)
        RC_IDLE:   if (|tmo) rc_q <= RC_TMO_EV;
        RC_TMO_EV: if (rc_ev_ready) rc_q <= RC_DRAIN;
        RC_DRAIN: begin
          if (flush) begin
            rc_q     <= RC_FF;
            rc_cnt_q <= '0;
          end
        end
        RC_FF:     if (bus_idle) rc_q <= RC_FF_RUN;
        RC_FF_RUN: begin
          if (jres_valid) begin
            if (32'(rc_cnt_q) == D - 1) begin
              rc_q <= RC_WAIT;
            end else begin
              rc_cnt_q <= rc_cnt_q + IW'(1);
              rc_q     <= RC_FF;
            end
          end
        end
        RC_WAIT:   if ((rc_wait_q == '0) && pf_done) rc_q <= RC_DONE_EV;
        default:   if (rc_ev_ready) rc_q <= RC_IDLE;  // RC_DONE_EV
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((rc_q == RC_IDLE) && (|tmo)) begin
      rc_die_q   <= tmo_die;
      rc_kind_q  <= cur_op[tmo_die].kind;
      rc_pmask_q <= cur_op[tmo_die].plane_mask;
      rc_tag_q   <= cur_op[tmo_die].tag;
    end
    if (rc_q == RC_FF_RUN) begin
      rc_wait_q <= ctl_i.tim[IDN_TIM_RST];
    end else if (rc_wait_q != '0) begin
      rc_wait_q <= rc_wait_q - IDN_TIM_W'(1);
    end
  end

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
  logic                                   pf_start;
  idn_chan_op_t                           pf_cop;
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
    if (rc_q == RC_FF) begin
      job       = '0;
      job.jk    = CH_JOB_RESET;
      job.ldie  = IDN_LDIE_W'(rc_cnt_q);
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
      .ins_req_i     ((ins_starts != '0) && !rc_busy),
      .ins_poll_i    ((ins_polls != '0) && !rc_busy),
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
      .abort_valid_i (abort_valid_i),
      .abort_tag_i   (abort_tag_i)
  );

  // ---------------------------------------------------------------------------------------
  // Slot frees of the programs flushed before their data input. At the flush, every die's
  // running program still waiting for its start job and every pending program are noted;
  // their operations stay in the die contexts (no operation is accepted until RESET_DONE).
  // After the flush, the walker walks each noted chain in free-only mode (lookups through
  // the next-slot port, each slot into the free queue, released at once), one program at
  // a time, while the FFh jobs run (they do not use the walker). RESET_DONE waits until
  // every noted program is walked and the free queue is empty. A program granted its start
  // job before the flush ran its data input to the confirm and freed its slots already.
  // One cycle selects and registers the next program, the next starts the walk.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PF_N = 2 * D;
  localparam int unsigned PF_W = $clog2(PF_N);

  logic [PF_N-1:0] pf_q;  // bit 2d: running program of die d, 2d+1: its pending one
  logic pf_v_q;  // pf_op_q holds the next program to walk
  idn_op_t pf_op_q;
  logic [PF_W-1:0] pf_idx;
  logic [IW-1:0] pf_die;
  logic pf_ld;
  logic [$clog2(FREE_DEPTH+1)-1:0] fq_cnt;

  always_comb begin
    pf_idx = '0;
    for (int i = PF_N - 1; i >= 0; i--) begin
      if (pf_q[i]) pf_idx = PF_W'(i);
    end
  end

  assign pf_die   = IW'(pf_idx >> 1);
  assign pf_ld    = (pf_q != '0) && !pf_v_q;
  assign pf_start = pf_v_q && !wk_busy;
  assign pf_done  = (pf_q == '0) && !pf_v_q && !wk_busy && (fq_cnt == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_q   <= '0;
      pf_v_q <= 1'b0;
    end else if (flush) begin
      for (int unsigned d = 0; d < D; d++) begin
        pf_q[2*d]   <= fl_cur[d];
        pf_q[2*d+1] <= fl_pend[d];
      end
    end else begin
      if (pf_ld) pf_q[pf_idx] <= 1'b0;
      if (pf_ld) pf_v_q <= 1'b1;
      else if (pf_start) pf_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_ld) pf_op_q <= pf_idx[0] ? pend_op[pf_die] : cur_op[pf_die];
  end

  always_comb begin
    pf_cop    = '0;
    pf_cop.op = pf_op_q;
  end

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
  // its last word, or at once when a free-only walk queues it. The walker pushes a slot
  // together with its sector descriptor (fill positions push neither a slot nor a read),
  // and the adapter reads the descriptors in order, so the n-th read report names the
  // n-th slot queued: releases count reports and free-only pushes.
  // The data input job that sends the data always runs to its confirm (a channel reset
  // waits for it), and the adapter never reads a slot again, so the slot is not needed
  // once its data is in the adapter.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned REL_W = $clog2(FREE_DEPTH + 1);

  idn_slot_t             fq_slot;
  logic                  fq_valid;
  logic      [REL_W-1:0] rel_q;
  logic                  fq_pop;
  logic                  fo_push;

  // A free-only walk runs only after the flush, when every queued slot is released
  // already (every data input ran to its confirm), so the release count stays in order.
  assign fo_push      = fpush_valid && fpush_ready && fpush_rel;

  assign fq_pop       = fq_valid && (rel_q != '0) && free_ready_i;
  assign free_valid_o = fq_valid && (rel_q != '0);
  assign free_o       = '{prog: 1'b1, slot: fq_slot};

  idn_fifo #(
      .T    (idn_slot_t),
      .DEPTH(FREE_DEPTH)
  ) u_freeq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fpush_valid),
      .in_ready_o (fpush_ready),
      .in_data_i  (fpush_slot),
      .out_valid_o(fq_valid),
      .out_ready_i(fq_pop),
      .out_data_o (fq_slot),
      .count_o    (fq_cnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= '0;
    end else begin
      rel_q <= rel_q + REL_W'(txr_valid_i) + REL_W'(fo_push) - REL_W'(fq_pop);
    end
  end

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
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ));
  // Program slot frees. A read report names a queued slot that is not yet released.
  a_release_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rel_q) <= 32'(fq_cnt));
  a_rdone_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) txr_valid_i |-> 32'(rel_q) < 32'(fq_cnt));

  // Per slot: read whole by the adapter (or queued by a free-only walk) and not yet freed.
  // A slot is freed only after its data was read or its program was flushed unstarted, and
  // marked once before each free (so no slot of a program is freed twice).
  logic [(1 << IDN_SLOT_W)-1:0] chk_read_q;
  logic                         chk_free_hs;

  assign chk_free_hs = free_valid_o && free_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_read_q <= '0;
    end else begin
      if (txr_valid_i) chk_read_q[txr_slot_i] <= 1'b1;
      if (fo_push) chk_read_q[fpush_slot] <= 1'b1;
      if (chk_free_hs) chk_read_q[fq_slot] <= 1'b0;
    end
  end

  a_free_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_free_hs |-> chk_read_q[fq_slot]);
  a_read_once_per_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) txr_valid_i |-> !chk_read_q[txr_slot_i]);
  a_fonly_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fo_push |-> !chk_read_q[fpush_slot]);
  a_fonly_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_start |-> (32'(rel_q) == 32'(fq_cnt)) && !txr_valid_i && !bwk_start);
  a_fonly_no_rdone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fo_push |-> !txr_valid_i && (32'(rel_q) == 32'(fq_cnt)));
  // At RESET_DONE the sequencer holds no program slot: every flushed program was walked
  // and every queued slot freed.
  a_reset_done_no_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rc_q == RC_DONE_EV) |-> (pf_q == '0) && !pf_v_q && !wk_busy && (fq_cnt == '0));
  a_pf_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pf_q != '0) || pf_v_q |-> (rc_q == RC_FF) || (rc_q == RC_FF_RUN) || (rc_q == RC_WAIT));

  // Per data input: slots read and slots confirmed since the walk started. Every slot of a
  // plane has been read when its confirm is issued, and at the end of the data input every
  // slot of the program has been freed or is queued with its release counted.
  logic                  chk_pw_q;
  logic [IDN_SECT_W+1:0] chk_rd_q;
  logic [IDN_SECT_W+1:0] chk_cf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_pw_q <= 1'b0;
      chk_rd_q <= '0;
      chk_cf_q <= '0;
    end else if (wk_start && wk_prog) begin
      chk_pw_q <= 1'b1;
      chk_rd_q <= '0;
      chk_cf_q <= '0;
    end else begin
      if (jres_valid && (jres.jk == CH_JOB_START)) chk_pw_q <= 1'b0;
      if (txr_valid_i) chk_rd_q <= chk_rd_q + (IDN_SECT_W + 2)'(1);
      if (release_v) chk_cf_q <= chk_cf_q + (IDN_SECT_W + 2)'(release_cnt);
    end
  end

  a_read_before_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_v |-> chk_pw_q && (32'(chk_rd_q) >= 32'(chk_cf_q) + 32'(release_cnt)));
  a_data_input_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jres_valid && (jres.jk == CH_JOB_START) && chk_pw_q |->
      !wk_busy && (32'(rel_q) == 32'(fq_cnt)) && (chk_rd_q == chk_cf_q));
  a_job_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid |-> job_ready);
  // Every job inserted into a data output is one that may be inserted and its die asks for;
  // while a poll of a die not yet polled at this boundary waits, the inserted job is one.
  a_ins_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid && !bus_idle |-> (rc_q != RC_FF) && req_valid[sel] && req_ins[sel] && grant[sel]);
  a_ins_poll_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid && !bus_idle && (ins_polls != '0) |-> req_poll[sel] && !bus_ins_pdone[sel]);
  // The age order is a strict order: the oldest of the waiting polls is one die.
  a_ins_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ins_polls != '0) |-> $onehot(
      ins_oldest
  ));
  a_ins_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  a_reset_wait_jres :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jres_valid && (jres.jk == CH_JOB_RESET) |-> (rc_q == RC_FF_RUN));
`endif

endmodule
