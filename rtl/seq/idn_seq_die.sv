// idn_seq_die: operation context of one die in the channel sequencer.
// Function: holds the die's running operation, one pending operation (accepted while the
//   die is busy, so the channel's operation port never waits behind one die) and one
//   suspended program or erase. Requests bus jobs (start, status poll, data output), tracks
//   the array busy time: the first check POLL_FIRST (read, program, erase; T_FEAT for
//   features, T_RST for reset) after the confirm, then every POLL_INT (every cycle while
//   a data output runs, when a status poll follows, watch_i); a check with the
//   synchronized R/B# low costs no bus time, with R/B# high it issues a status read
//   (program, erase, reset, features, suspend) or goes straight to data output (reads,
//   get features). Cache programs (15h) are pipelined: once R/B# shows the cache register
//   free, the die's next program starts while the array still programs the page, which
//   stays here as the previous program until a status read after the next confirm shows
//   it finished (FAILC its result); with no next program, status reads wait for ARDY.
//   Times out the busy phase, and a wait in its start job (two-plane 32h or 11h), with the
//   per-kind limit and raises tmo_o until the channel reset flushes it. Takes a pending
//   suspend only T_WB + CH_RB_LAT after the busy phase began, with R/B# low; a suspend whose
//   die shows R/B# high while its start job waits for the bus is withdrawn, one that finds
//   R/B# high in its command step is dropped. Emits events.
// Latency: a pending operation starts the cycle after the running one ends.
// Handshakes: operation push only when pend_full_o is low; job requests are granted by a
//   one-cycle pulse; job results are one-cycle pulses; events valid/ready.
module idn_seq_die #(
    parameter idn_pkg::idn_cfg_t CFG  = idn_pkg::IDN_CFG_DATACENTER,
    parameter int unsigned       LDIE = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  idn_pkg::idn_ctl_t            ctl_i,
    input  logic                         flush_i,
    // Operation intake
    input  logic                         op_valid_i,
    input  idn_chan_pkg::idn_chan_op_t   op_i,
    output logic                         pend_full_o,
    // Bus job request and grant
    output logic                         req_valid_o,
    output idn_chan_pkg::idn_chan_job_t  req_o,
    input  logic                         grant_i,
    // Bus job result for this die
    input  logic                         jres_valid_i,
    input  idn_chan_pkg::idn_chan_jres_t jres_i,
    // Synchronized R/B# of this die (1: ready)
    input  logic                         rb_i,
    // A data output runs on the bus (running or paused): R/B# is checked every cycle
    input  logic                         watch_i,
    // The bus engine runs this die's job and waits in it for the die's R/B# (the plane loop
    // after 32h or 11h); the wait ends when this die times out (tmo_o)
    input  logic                         jw_i,
    // Abort by tag
    input  logic                         abort_valid_i,
    input  idn_pkg::idn_tag_t            abort_tag_i,
    // Events
    output idn_pkg::idn_op_ev_t          ev_o,
    output logic                         ev_valid_o,
    input  logic                         ev_ready_i,
    // Timeout of the running operation (held until flush_i) and its operation
    output logic                         tmo_o,
    output idn_pkg::idn_op_t             cur_op_o,
    // A read's data output is running, or a DATA_DONE is not yet queued (holds the flush)
    output logic                         data_ev_o,
    // Programs whose data input has not started, for the channel reset's slot frees: the
    // running program waits for its start job, the pending operation is a program. Both
    // operations stay readable after the flush (no operation arrives until RESET_DONE).
    output logic                         fl_cur_o,
    output logic                         fl_pend_o,
    output idn_pkg::idn_op_t             pend_op_o
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  if (LDIE >= CFG.DIES_PER_CH) begin : g_check_ldie
    $fatal(1, "idn_seq_die: die index out of range");
  end

  localparam logic [IDN_NSTAT_W-1:0] NSTAT_READY =
      IDN_NSTAT_W'((1 << IDN_NST_WP_N) | (1 << IDN_NST_RDY) | (1 << IDN_NST_ARDY));
  localparam logic [IDN_NSTAT_W-1:0] FAIL_BIT = IDN_NSTAT_W'(1 << IDN_NST_FAIL);

  typedef enum logic [3:0] {
    S_IDLE,
    S_START,
    S_RUN,
    S_EV_DATA,
    S_BUSY,
    S_POLL,
    S_XFER,
    S_EV_DONE,
    S_CSTART,  // cache read: 00h-row-31h of the pending read moves this page to the cache
    S_CEND,  // cache read end: 3Fh moves this page to the cache register
    S_CBUSY,  // short busy of the cache move, then data output from the cache register
    S_CWAIT,  // cache program: cache register free, array busy; next program or ARDY
    S_EV_PREV,  // OP_DONE of the previous cache program
    S_TMO
  } dstate_e;

  dstate_e                         st_q;
  idn_chan_op_t                    cop_q;
  logic                            pend_v_q;
  idn_chan_op_t                    pend_q;
  logic          [            1:0] pend_cut_q;
  logic                            susp_v_q;
  idn_chan_op_t                    susp_q;
  logic          [  IDN_TMR_W-1:0] susp_tmo_q;
  logic          [            1:0] cut_q;
  logic                            busy_q;  // array busy phase: timers run
  logic                            need_stat_q;  // a status read ends the busy phase
  logic                            pp_q;  // plane polled next
  logic          [IDN_NSTAT_W-1:0] nstat_q;
  logic          [            1:0] fail_q;
  logic          [   CH_RES_W-1:0] res_q;
  logic          [  IDN_TIM_W-1:0] poll_q;
  logic          [  IDN_TMR_W-1:0] tmo_q;
  idn_chan_job_e                   rjk_q;  // job in flight
  logic                            act_c31_q;  // running read started by 31h: needs 3Fh/31h
  logic                            pend_st_q;  // pending read started by a 31h
  logic                            nofast_q;  // data output from the cache register
  logic                            runp_q;  // job in flight is the pending read's 31h
  logic                            cend_q;  // job in flight is the 3Fh
  logic                            cache_next;
  logic                            promote;
  // Cache program pipeline: the previous page, still in the array when the next started.
  logic                            prev_v_q;
  logic          [            1:0] prev_pm_q;
  idn_tag_t      [            1:0] prev_tag_q;
  logic          [            1:0] prev_fail_q;
  logic                            ardy_q;  // ARDY in every status read of this round
  logic                            cdone_q;  // last round: ARDY in all its reads
  logic                            cprog;
  logic          [            1:0] poll_pm;
  logic                            poll_two;
  logic                            poll_first;
  logic                            round_more;
  logic                            ardy_all;
  logic                            poll_end;
  logic                            take_fol;
  logic                            cw_from_busy;
  logic                            cw_from_poll;
  logic                            cw_from_prev;
  logic                            cw_enter;
  logic                            cur_pl;
  logic          [IDN_NSTAT_W-1:0] prev_nstat;

  idn_nop_e                        kind;
  logic                            use78;
  logic                            susp_ok;
  logic                            take_pend;
  logic                            swap_susp;
  logic                            susp_drop;  // suspend job ended without its command
  logic                            susp_wrdy_q;  // last cycle: suspend start waited, R/B# high
  logic                            susp_wrdy;  // and still waits: withdraw it
  logic                            susp_wdraw;  // waiting suspend start withdrawn (R/B# high)
  logic                            susp_back;  // suspended operation back in its busy phase
  logic                            drop_pend;
  logic                            busy_start;
  logic          [  IDN_TIM_W-1:0] busy_delay;
  idn_tmo_e                        busy_tmo;
  logic                            busy_stat;
  logic                            restore;
  logic          [  IDN_TIM_W-1:0] twb_lat;
  logic          [  IDN_TIM_W-1:0] poll_int;
  logic          [  IDN_TIM_W-1:0] poll_int_m1;
  logic          [            7:0] st_byte;
  logic                            st_rdy;
  logic                            poll_due;
  logic                            bchk;  // R/B# check in the busy phase this cycle
  logic                            armed_q;  // first check of the busy phase past
  logic                            tmo_exp;
  logic                            jw_q;  // jw_i of the last cycle: the wait's timer is loaded
  logic          [  IDN_TIM_W-1:0] wb_q;  // cycles until R/B# shows the busy phase
  logic                            susp_gate;
  logic          [            1:0] abort_hit;
  logic          [            1:0] pend_abort_hit;

  assign kind = cop_q.op.kind;
  assign cprog = (kind == IDN_NOP_PROGRAM) && cop_q.op.cache;
  assign use78       = ctl_i.opt[IDN_OPT_READ_STAT_EN].en &&
      ((kind == IDN_NOP_PROGRAM) || (kind == IDN_NOP_ERASE));
  assign susp_ok = ctl_i.susp_en && ctl_i.opt[IDN_OPT_SUSPEND].en && ctl_i.opt[IDN_OPT_RESUME].en;
  assign twb_lat = ctl_i.tim[IDN_TIM_WB] + IDN_TIM_W'(CH_RB_LAT);
  assign poll_int = ctl_i.tim[IDN_TIM_POLL_I];
  assign st_byte = jres_i.bytes[7:0];
  assign st_rdy = st_byte[IDN_NST_RDY];
  assign poll_due = (poll_q == '0);
  // While a data output runs, a die that waits for a status poll checks its R/B# in every
  // cycle once its first check is past (a check costs no bus time): the poll can run only
  // at a sector boundary, and a request raised at once is up for the first boundary after
  // R/B# instead of up to POLL_INT later. Outside data outputs the checks keep POLL_INT.
  assign bchk = poll_due || (watch_i && armed_q && need_stat_q);
  assign poll_int_m1 = (poll_int == '0) ? '0 : poll_int - IDN_TIM_W'(1);
  // In the busy phase between bus jobs, and in a wait for the die inside this die's bus job
  // (the plane loop after 32h or 11h, whose timer is loaded as the wait begins): the bus
  // engine ends the waiting job at the die's timeout without further beats.
  assign tmo_exp = (tmo_q == '0) &&
      ((busy_q && ((st_q == S_BUSY) || (st_q == S_POLL) || (st_q == S_CBUSY) ||
                   (st_q == S_CWAIT))) || ((st_q == S_RUN) && jw_i && jw_q));
  // A suspend is sent only once R/B# shows the busy phase: T_WB plus the R/B# synchronizer
  // latency after the start job (or the resume) ended, and while the synchronized R/B# is
  // low (a die whose R/B# rose has finished, or finishes, without a suspend).
  assign susp_gate = (wb_q == '0) && !rb_i;
  assign pend_full_o = pend_v_q;
  assign tmo_o = (st_q == S_TMO);
  assign cur_op_o = cop_q.op;
  // A program in S_START has not been granted its start job (the data input); a granted
  // one runs its data input to the confirm before the flush (the flush waits for the bus).
  assign fl_cur_o = (st_q == S_START) && (kind == IDN_NOP_PROGRAM);
  assign fl_pend_o = pend_v_q && !pend_st_q && (pend_q.op.kind == IDN_NOP_PROGRAM);
  assign pend_op_o = pend_q.op;
  // A DATA_DONE that must not be lost to a channel reset holds the flush. A read's, from the
  // grant of its data output job until the event is queued: its sectors land in their slots
  // (the scheduler would run the read again on a chain whose slots the DMA frees). A
  // program's or an erase's, from its start job's end (last confirm issued) until queued:
  // the page or block is then in doubt, which the recovery engine learns only from it.
  assign data_ev_o = ((kind == IDN_NOP_READ) && (st_q == S_RUN) && (rjk_q == CH_JOB_XFER)) ||
                     (st_q == S_EV_DATA);

  // Random cache read: the running read asked for one and the next read of the die waits.
  assign cache_next = (kind == IDN_NOP_READ) && cop_q.op.cache && pend_v_q && !pend_st_q &&
      (pend_q.op.kind == IDN_NOP_READ) && !pend_q.op.retry &&
      (pend_q.op.plane_mask == cop_q.op.plane_mask);
  // The pending read, already in the array, takes over when the running one has ended.
  assign promote = (st_q == S_EV_DONE) && ev_ready_i && pend_st_q;

  // ---------------------------------------------------------------------------------------
  // Cache program pipeline. After the confirm 15h, R/B# high means the cache register is
  // free while the array may still program the page (ARDY low). The die's next program
  // then starts at once (S_CWAIT); the page becomes the previous program, which has
  // finished once the die is ready again after the next confirm: the die moves the next
  // page into the page register only when the array is done. That status read reports
  // the previous page in FAILC. A cache program with no next program waits for ARDY:
  // one status read POLL_FIRST_P after the cache register is free, then every POLL_INT.
  // Status rounds cover the planes of the running and of the previous program (78h).
  // ---------------------------------------------------------------------------------------
  assign poll_pm = cop_q.op.plane_mask | (prev_v_q ? prev_pm_q : 2'b00);
  assign poll_two = &poll_pm;
  assign poll_first = !poll_pm[0];
  assign round_more = use78 && poll_two && (pp_q == poll_first);
  assign ardy_all = ardy_q && st_byte[IDN_NST_ARDY];
  assign cur_pl = !use78 || cop_q.op.plane_mask[pp_q];
  // The last status read of a round with RDY set that ends the running operation.
  assign poll_end   = jres_valid_i && (rjk_q == CH_JOB_POLL) && st_rdy &&
      (!cprog || (!round_more && ardy_all));

  assign take_fol = (st_q == S_CWAIT) && pend_v_q && !pend_st_q && !susp_v_q &&
      (pend_q.op.kind == IDN_NOP_PROGRAM) && !flush_i && !tmo_exp;
  assign cw_from_busy = (st_q == S_BUSY) && !swap_susp && bchk && rb_i && cprog && !prev_v_q;
  assign cw_from_poll = (st_q == S_RUN) && jres_valid_i && (rjk_q == CH_JOB_POLL) && st_rdy &&
      !round_more && !prev_v_q && cprog && !ardy_all;
  assign cw_from_prev = (st_q == S_EV_PREV) && ev_ready_i && cprog && !cdone_q;
  assign cw_enter = cw_from_busy || cw_from_poll || cw_from_prev;

  // ---------------------------------------------------------------------------------------
  // Pending operation: start it when the die is idle; a suspend takes the die from a
  // program or erase in its busy phase when suspend is enabled.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    take_pend = 1'b0;
    swap_susp = 1'b0;
    drop_pend = 1'b0;
    if (pend_v_q && !pend_st_q && !flush_i) begin
      if (st_q == S_IDLE) begin
        unique case (pend_q.op.kind)
          // A suspend or resume with nothing to act on is dropped without an event: its
          // tags are those of the program or erase, whose own events report it.
          IDN_NOP_SUSPEND:                drop_pend = 1'b1;  // nothing to suspend
          IDN_NOP_RESUME: begin
            if (susp_v_q) take_pend = 1'b1;
            else drop_pend = 1'b1;  // nothing suspended
          end
          IDN_NOP_PROGRAM, IDN_NOP_ERASE: take_pend = !susp_v_q;
          default:                        take_pend = 1'b1;
        endcase
      end else if ((st_q == S_BUSY) && (pend_q.op.kind == IDN_NOP_SUSPEND) && susp_ok &&
                   !susp_v_q && ((kind == IDN_NOP_PROGRAM) || (kind == IDN_NOP_ERASE)) &&
                   !cprog && !prev_v_q && !tmo_exp && susp_gate) begin
        swap_susp = 1'b1;
      end
    end
  end

  // Busy phase parameters at the end of a start job.
  always_comb begin
    busy_start = 1'b0;
    busy_delay = ctl_i.tim[IDN_TIM_POLL_R];
    busy_tmo   = IDN_TMO_OTHER;
    busy_stat  = 1'b1;
    if (jres_valid_i && (st_q == S_RUN) && (rjk_q == CH_JOB_START) && !runp_q && !cend_q &&
        !susp_drop) begin
      busy_start = 1'b1;
      unique case (kind)
        IDN_NOP_READ: begin
          busy_tmo  = IDN_TMO_READ;
          busy_stat = 1'b0;
        end
        IDN_NOP_PROGRAM: begin
          // A cache program frees its cache register after a short busy time; the program
          // after a cache program waits for the previous page, already under way.
          busy_delay = (cop_q.op.cache || prev_v_q) ? poll_int : ctl_i.tim[IDN_TIM_POLL_P];
          busy_tmo   = IDN_TMO_PROG;
        end
        IDN_NOP_ERASE: begin
          busy_delay = ctl_i.tim[IDN_TIM_POLL_E];
          busy_tmo   = IDN_TMO_ERASE;
        end
        IDN_NOP_RESET: begin
          busy_delay = ctl_i.tim[IDN_TIM_RST];
          busy_tmo   = IDN_TMO_RESET;
        end
        IDN_NOP_SET_FEAT: busy_delay = ctl_i.tim[IDN_TIM_FEAT];
        IDN_NOP_GET_FEAT: begin
          busy_delay = ctl_i.tim[IDN_TIM_FEAT];
          busy_stat  = 1'b0;
        end
        IDN_NOP_SUSPEND: busy_delay = poll_int;
        default: busy_start = 1'b0;  // read ID, read status, resume: no busy phase
      endcase
    end
  end

  assign restore = (st_q == S_EV_DONE) && ev_ready_i && (kind == IDN_NOP_RESUME);
  // The suspend waited for the bus (behind another die's data input or output) and the die
  // showed ready in the suspend's command step, so the bus engine sent no command: the
  // program or erase has finished. It becomes the running operation again, in its busy phase
  // with its timers as they were (no command went to the die, so R/B# stays valid): its next
  // check reads its status and it ends with its own events. The suspend has no event.
  assign susp_drop = jres_valid_i && jres_i.susp_drop && (st_q == S_RUN) &&
      (rjk_q == CH_JOB_START) && (kind == IDN_NOP_SUSPEND);
  // The suspend's start job waits for the bus (behind another die's data output or program
  // data input, which no start is inserted into) and the die shows ready: the program or
  // erase has finished. In the next cycle, if the job is still not granted, the request is
  // withdrawn (req_valid_o is low, so no grant can come with it) and the operation goes back
  // to its busy phase as after a drop, where its check, due at once, asks for a status poll:
  // a poll may be inserted at the next sector boundary of a data output, and goes first once
  // the bus is idle. R/B# is registered first, so that the R/B# input stays off the request's
  // path through the arbiter to the bus engine; a grant in the cycle R/B# shows high still
  // runs the job, which the bus engine drops in its command step. A die that shows ready
  // stays ready until its next command, and no command reaches it while its suspend waits.
  assign susp_wrdy = (st_q == S_START) && susp_wrdy_q;
  assign susp_wdraw = susp_wrdy && !flush_i;
  assign susp_back = susp_drop || susp_wdraw;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      abort_hit[p] = abort_valid_i && cop_q.op.plane_mask[p] &&
          (cop_q.op.tag[p] == abort_tag_i) && (kind == IDN_NOP_READ);
      pend_abort_hit[p] = abort_valid_i && pend_q.op.plane_mask[p] &&
          (pend_q.op.tag[p] == abort_tag_i) && (pend_q.op.kind == IDN_NOP_READ);
    end
  end

  // ---------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q       <= S_IDLE;
      pend_v_q   <= 1'b0;
      pend_cut_q <= '0;
      susp_v_q   <= 1'b0;
      busy_q     <= 1'b0;
      cut_q      <= '0;
      pend_st_q  <= 1'b0;
      act_c31_q  <= 1'b0;
      prev_v_q   <= 1'b0;
    end else if (flush_i) begin
      st_q      <= S_IDLE;
      pend_v_q  <= 1'b0;
      susp_v_q  <= 1'b0;
      busy_q    <= 1'b0;
      pend_st_q <= 1'b0;
      act_c31_q <= 1'b0;
      prev_v_q  <= 1'b0;
    end else begin
      // Cache read pipeline
      if (promote) begin
        pend_st_q <= 1'b0;
        act_c31_q <= 1'b1;
      end else begin
        if (jres_valid_i && runp_q) pend_st_q <= 1'b1;
        if (take_pend || swap_susp || take_fol) act_c31_q <= 1'b0;
      end
      // Previous cache program
      if (take_fol) prev_v_q <= 1'b1;
      else if ((st_q == S_EV_PREV) && ev_ready_i) prev_v_q <= 1'b0;
      // Pending register
      if (take_pend || swap_susp || drop_pend || promote || take_fol) begin
        pend_v_q <= 1'b0;
      end else if (op_valid_i) begin
        pend_v_q   <= 1'b1;
        pend_cut_q <= '0;
      end
      if (pend_v_q) pend_cut_q <= pend_cut_q | pend_abort_hit;
      if (take_pend || swap_susp || promote || take_fol) begin
        cut_q <= pend_cut_q | pend_abort_hit;
      end else begin
        cut_q <= cut_q | abort_hit;
      end
      if (swap_susp) susp_v_q <= 1'b1;
      else if (restore || susp_back) susp_v_q <= 1'b0;
      // Busy phase
      if (busy_start || restore || susp_back || promote || (jres_valid_i && (runp_q || cend_q)))
      begin
        busy_q <= 1'b1;
      end else if ((st_q == S_CBUSY) && poll_due && rb_i) begin
        busy_q <= 1'b0;
      end else if (swap_susp || poll_end || ((st_q == S_BUSY) && bchk && rb_i && !need_stat_q))
        busy_q <= 1'b0;
      // Operation state
      if (tmo_exp) begin
        st_q <= S_TMO;
      end else begin
        unique case (st_q)
          S_IDLE: begin
            if (take_pend) st_q <= S_START;
          end
          S_START: begin
            if (susp_wdraw) st_q <= S_BUSY;
            else if (grant_i) st_q <= S_RUN;
          end
          S_POLL, S_XFER, S_CSTART, S_CEND: begin
            if (grant_i) st_q <= S_RUN;
          end
          S_RUN: begin
            if (jres_valid_i) begin
              unique case (rjk_q)
                CH_JOB_START: begin
                  if (runp_q || cend_q) st_q <= S_CBUSY;
                  else if (susp_drop) st_q <= S_BUSY;
                  else if ((kind == IDN_NOP_PROGRAM) || (kind == IDN_NOP_ERASE)) begin
                    st_q <= S_EV_DATA;
                  end else if (busy_start) st_q <= S_BUSY;
                  else st_q <= S_EV_DONE;
                end
                CH_JOB_POLL: begin
                  if (!st_rdy) st_q <= S_BUSY;
                  else if (round_more) st_q <= S_POLL;
                  else if (prev_v_q) st_q <= S_EV_PREV;
                  else if (cw_from_poll) st_q <= S_CWAIT;
                  else st_q <= S_EV_DONE;
                end
                default: begin  // data output
                  st_q <= (kind == IDN_NOP_READ) ? S_EV_DATA : S_EV_DONE;
                end
              endcase
            end
          end
          S_EV_DATA: begin
            if (ev_ready_i) st_q <= (kind == IDN_NOP_READ) ? S_EV_DONE : S_BUSY;
          end
          S_BUSY: begin
            if (swap_susp) st_q <= S_START;
            else if (bchk && rb_i) begin
              if (cw_from_busy) st_q <= S_CWAIT;
              else if (need_stat_q) st_q <= S_POLL;
              else if (cache_next) st_q <= S_CSTART;
              else if ((kind == IDN_NOP_READ) && act_c31_q) st_q <= S_CEND;
              else st_q <= S_XFER;
            end
          end
          S_CBUSY: begin
            if (poll_due && rb_i) st_q <= S_XFER;
          end
          S_CWAIT: begin
            if (take_fol) st_q <= S_START;
            else if (poll_due) st_q <= S_POLL;
          end
          S_EV_PREV: begin
            if (ev_ready_i) st_q <= cw_from_prev ? S_CWAIT : S_EV_DONE;
          end
          S_EV_DONE: begin
            if (ev_ready_i) st_q <= (restore || promote) ? S_BUSY : S_IDLE;
          end
          default: ;  // S_TMO: until the channel reset
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) susp_wrdy_q <= 1'b0;
    else susp_wrdy_q <= (st_q == S_START) && (kind == IDN_NOP_SUSPEND) && rb_i && !flush_i;
  end

  // Operation registers, timers and results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cop_q       <= '0;
      pend_q      <= '0;
      susp_q      <= '0;
      susp_tmo_q  <= '0;
      nstat_q     <= NSTAT_READY;
      fail_q      <= '0;
      res_q       <= '0;
      pp_q        <= 1'b0;
      prev_pm_q   <= '0;
      prev_tag_q  <= '0;
      prev_fail_q <= '0;
      ardy_q      <= 1'b1;
      cdone_q     <= 1'b0;
      rjk_q       <= idn_chan_job_e'(0);
      runp_q      <= 1'b0;
      cend_q      <= 1'b0;
      nofast_q    <= 1'b0;
      poll_q      <= '0;
      tmo_q       <= '0;
      need_stat_q <= 1'b0;
      armed_q     <= 1'b0;
      jw_q        <= 1'b0;
      wb_q        <= '0;
    end else begin
      jw_q <= jw_i;
      // R/B# valid for the suspend gate: T_WB plus the synchronizer latency after the start
      // job that began the busy phase, or after the resume.
      if (busy_start || restore) begin
        wb_q <= twb_lat;
      end else if (wb_q != '0) begin
        wb_q <= wb_q - IDN_TIM_W'(1);
      end
      if (take_pend || swap_susp || promote || take_fol) begin
        cop_q   <= pend_q;
        nstat_q <= NSTAT_READY;
        fail_q  <= '0;
        res_q   <= '0;
        pp_q    <= !(pend_q.op.plane_mask[0] || (take_fol && cop_q.op.plane_mask[0]));
      end else if (restore || susp_back) begin
        cop_q   <= susp_q;
        nstat_q <= NSTAT_READY;
        fail_q  <= '0;
        pp_q    <= !susp_q.op.plane_mask[0];
      end
      if (op_valid_i && !pend_v_q) begin
        pend_q <= op_i;
      end
      // Previous cache program: its planes, tags and FAILC per plane.
      if (take_fol) begin
        prev_pm_q   <= cop_q.op.plane_mask;
        prev_tag_q  <= cop_q.op.tag;
        prev_fail_q <= '0;
      end else if (jres_valid_i && (rjk_q == CH_JOB_POLL) && st_rdy && prev_v_q) begin
        if (!use78) prev_fail_q <= st_byte[IDN_NST_FAILC] ? prev_pm_q : 2'b00;
        else if (prev_pm_q[pp_q]) prev_fail_q[pp_q] <= st_byte[IDN_NST_FAILC];
      end
      if (take_pend || swap_susp || promote || take_fol || restore || susp_back || cw_enter) begin
        ardy_q <= 1'b1;
      end else if (jres_valid_i && (rjk_q == CH_JOB_POLL) && st_rdy) begin
        ardy_q  <= round_more ? ardy_all : 1'b1;
        cdone_q <= ardy_all;
      end
      if (swap_susp) begin
        susp_q     <= cop_q;
        susp_tmo_q <= tmo_q;
      end
      if (grant_i) begin
        rjk_q  <= req_o.jk;
        runp_q <= (st_q == S_CSTART);
        cend_q <= (st_q == S_CEND);
      end
      if ((st_q == S_BUSY) && bchk && rb_i) begin
        nofast_q <= 1'b0;
      end else if (st_q == S_CBUSY) begin
        nofast_q <= 1'b1;
      end
      // Status and returned bytes
      if (jres_valid_i && (rjk_q == CH_JOB_POLL) && st_rdy) begin
        // FAIL is ORed over the operation's planes polled; the other bits are the last status
        // read.
        nstat_q <= (st_byte & ~FAIL_BIT) | (nstat_q & FAIL_BIT) | (cur_pl ? st_byte & FAIL_BIT : '0);
        if (!use78) fail_q <= st_byte[IDN_NST_FAIL] ? cop_q.op.plane_mask : 2'b00;
        else if (cur_pl) fail_q[pp_q] <= st_byte[IDN_NST_FAIL];
        pp_q  <= 1'b1;
        res_q <= CH_RES_W'(st_byte);
      end else if (jres_valid_i && (rjk_q != CH_JOB_POLL) && !runp_q && !cend_q) begin
        res_q <= jres_i.bytes;
        if (kind == IDN_NOP_READ_STATUS) nstat_q <= jres_i.bytes[7:0];
      end
      // A new round of status reads for ARDY: the earlier FAIL bits were not valid.
      if (cw_enter) begin
        nstat_q <= NSTAT_READY;
        fail_q  <= '0;
        pp_q    <= !cop_q.op.plane_mask[0];
      end
      // Poll timer: first delay at least T_WB plus the R/B# latency, then POLL_INT.
      if (cw_enter) begin
        poll_q <= cw_from_poll ? poll_int : ctl_i.tim[IDN_TIM_POLL_P];
      end else if (busy_start) begin
        poll_q <= (busy_delay > twb_lat) ? busy_delay : twb_lat;
      end else if (restore || promote || (jres_valid_i && (runp_q || cend_q))) begin
        poll_q <= (poll_int > twb_lat) ? poll_int : twb_lat;
      end else if (((st_q == S_BUSY) || (st_q == S_CBUSY)) && poll_due) begin
        // The check cycle itself counts: the next check is POLL_INT cycles after this one.
        poll_q <= poll_int_m1;
      end else if (jres_valid_i && (rjk_q == CH_JOB_POLL) && !st_rdy) begin
        poll_q <= poll_int;
      end else if (!poll_due) begin
        poll_q <= poll_q - IDN_TIM_W'(1);
      end
      // Every-cycle R/B# checks during data outputs begin after the first timed check.
      if (busy_start || restore || promote || (jres_valid_i && (runp_q || cend_q)) || cw_enter)
      begin
        armed_q <= 1'b0;
      end else if ((st_q == S_BUSY) && poll_due) begin
        armed_q <= 1'b1;
      end
      // Timeout counter of the busy phase
      if (busy_start) begin
        tmo_q       <= ctl_i.tmo[busy_tmo];
        need_stat_q <= busy_stat;
      end else if (restore || susp_back) begin
        tmo_q       <= susp_tmo_q;
        need_stat_q <= 1'b1;
      end else if (promote || (jres_valid_i && (runp_q || cend_q))) begin
        tmo_q       <= ctl_i.tmo[IDN_TMO_READ];
        need_stat_q <= 1'b0;
      end else if (jw_i && !jw_q) begin
        // A wait for the die inside its start job (two-plane read or program) has the limit
        // of the operation's kind; the busy phase after the job has its own.
        tmo_q <= ctl_i.tmo[(kind==IDN_NOP_PROGRAM)?IDN_TMO_PROG : IDN_TMO_READ];
      end else if ((busy_q || jw_i) && (tmo_q != '0)) begin
        tmo_q <= tmo_q - IDN_TMR_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job request and events
  // ---------------------------------------------------------------------------------------
  always_comb begin
    req_o        = '0;
    req_o.ldie   = IDN_LDIE_W'(LDIE);
    req_o.use78  = use78;
    req_o.pp     = pp_q;
    req_o.cut    = cut_q;
    req_o.cop    = (st_q == S_CSTART) ? pend_q : cop_q;
    req_o.c31    = (st_q == S_CSTART);
    req_o.c3f    = (st_q == S_CEND);
    req_o.nofast = nofast_q;
    unique case (st_q)
      S_POLL:  req_o.jk = CH_JOB_POLL;
      S_XFER:  req_o.jk = CH_JOB_XFER;
      default: req_o.jk = CH_JOB_START;
    endcase
  end

  // Not gated by the flush: the flush comes only while the channel reset runs, when the
  // arbiter grants no job (its path from the walker would otherwise run through every die
  // context into the arbiter and on to the bus engine's walker).
  assign req_valid_o = !tmo_exp && !susp_wrdy &&
      ((st_q == S_START) || (st_q == S_POLL) || (st_q == S_XFER) || (st_q == S_CSTART) ||
       (st_q == S_CEND));

  always_comb begin
    ev_o             = '0;
    ev_o.kind        = kind;
    ev_o.ldie        = IDN_LDIE_W'(LDIE);
    ev_o.plane_mask  = cop_q.op.plane_mask;
    ev_o.tag         = cop_q.op.tag;
    ev_o.nstat       = nstat_q;
    ev_o.fail_planes = fail_q;
    ev_o.result      = res_q;
    ev_o.retry       = cop_q.op.retry;
    ev_o.retry_idx   = cop_q.op.retry_idx;
    if (st_q == S_EV_DATA) begin
      ev_o.ev = IDN_EV_DATA_DONE;
    end else if (st_q == S_EV_PREV) begin
      ev_o.ev          = IDN_EV_OP_DONE;
      ev_o.kind        = IDN_NOP_PROGRAM;
      ev_o.plane_mask  = prev_pm_q;
      ev_o.tag         = prev_tag_q;
      ev_o.nstat       = prev_nstat;
      ev_o.fail_planes = prev_fail_q;
      ev_o.result      = CH_RES_W'(prev_nstat);
    end else if (kind == IDN_NOP_SUSPEND) begin
      ev_o.ev = IDN_EV_SUSPENDED;
    end else if (kind == IDN_NOP_RESUME) begin
      ev_o.ev = IDN_EV_RESUMED;
    end else begin
      ev_o.ev = IDN_EV_OP_DONE;
    end
  end

  assign prev_nstat = NSTAT_READY | ((prev_fail_q != '0) ? FAIL_BIT : '0);
  assign ev_valid_o = !flush_i && ((st_q == S_EV_DATA) || (st_q == S_EV_DONE) ||
      (st_q == S_EV_PREV));

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> !pend_v_q);
  a_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> req_valid_o);
  a_jres_die :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jres_valid_i |-> (jres_i.ldie == IDN_LDIE_W'(LDIE)) && (jres_i.jk == rjk_q));
  // A job that timed out in its wait for the die ends after the timeout.
  a_jres_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jres_valid_i |-> (st_q == S_RUN) || (st_q == S_TMO));
  a_jw_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jw_i |-> (st_q == S_RUN) || (st_q == S_TMO));
  // Suspend gate: a suspend is taken only T_WB plus the R/B# synchronizer latency or more
  // after the job that began the busy phase (or the resume) ended, with R/B# low.
  logic [IDN_TIM_W-1:0] chk_since_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_since_q <= '0;
    else if (busy_start || restore) chk_since_q <= '0;
    else if (chk_since_q != '1) chk_since_q <= chk_since_q + IDN_TIM_W'(1);
  end
  a_susp_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    swap_susp |-> !rb_i && (chk_since_q >= twb_lat) && ((kind == IDN_NOP_PROGRAM) ||
      (kind == IDN_NOP_ERASE)));
  // The suspend's command goes out only with R/B# still low (idn_seq_bus, a_susp_rb_low); a
  // suspend job that sent none ends only the suspend of this die's suspended operation, which
  // is then back in its busy phase, with no event of the suspend.
  a_susp_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jres_valid_i && jres_i.susp_drop |-> (st_q == S_RUN) && (rjk_q == CH_JOB_START) &&
      (kind == IDN_NOP_SUSPEND) && susp_v_q);
  a_susp_drop_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    susp_back |=> (st_q == S_BUSY) && busy_q && !susp_v_q && need_stat_q &&
      ((kind == IDN_NOP_PROGRAM) || (kind == IDN_NOP_ERASE)));
  // A waiting suspend start is withdrawn only while its die shows ready.
  a_susp_wdraw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    susp_wdraw |-> !grant_i && !req_valid_o && susp_v_q && rb_i);
  // A job request waits for its grant with its job unchanged; only the cut planes of a read
  // may grow (abort), a timeout withdraws a waiting poll (in the cycle it expires, tmo_exp,
  // the cycle before tmo_o), and a die that shows ready withdraws its suspend start.
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    req_valid_o && !grant_i |=> tmo_o || tmo_exp || susp_wdraw || (req_valid_o && $stable(
      {req_o.jk, req_o.ldie, req_o.use78, req_o.pp, req_o.c31, req_o.c3f, req_o.nofast, req_o.cop}
  ) && ((req_o.cut & $past(
      req_o.cut
  )) == $past(
      req_o.cut
  ))));
  // A DATA_DONE is never lost to a channel reset: the flush waits until it is queued (a
  // program's or erase's then precedes the RESET_DONE, so the scheduler's CUT of its tag).
  a_no_flush_data_ev :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> (st_q != S_EV_DATA));
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o
  ));
`endif

endmodule
