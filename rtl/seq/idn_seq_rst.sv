// idn_seq_rst: channel reset of the channel sequencer after a timeout.
// Function: on a die context's timeout emits TIMEOUT (kind, planes, tags and retry state of
//   the timed-out operation), waits until the bus engine and the walker are idle and every
//   DATA_DONE owed (data output ran, last confirm issued) is queued, flushes the dies, issues
//   an FFh job to each die in turn, waits T_RST, and emits RESET_DONE once every program
//   flushed before its data input has had its slots walked in free-only mode and the free
//   queue is empty. The flushed programs (each die's running program still waiting for its
//   start job and its pending program) are walked one at a time while the FFh jobs run.
// Latency: TIMEOUT leaves one cycle after the timeout; a free-only walk starts two cycles
//   after the previous one ended (one selects and registers the program, one starts it).
// Handshakes: events valid/ready (held until taken); the FFh job is offered while the bus
//   engine is idle and taken at once; free-only walk start is a pulse while the walker is
//   idle.
module idn_seq_rst #(
    parameter  idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       D   = CFG.DIES_PER_CH,
    localparam int unsigned       IW  = (D > 1) ? $clog2(D) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // T_RST in core cycles
    input logic [idn_pkg::IDN_TIM_W-1:0] t_rst_i,
    // Die contexts: timeouts, operations, programs to free at a flush, reads finishing
    input logic [D-1:0] tmo_i,
    input idn_pkg::idn_op_t [D-1:0] cur_op_i,
    input idn_pkg::idn_op_t [D-1:0] pend_op_i,
    input logic [D-1:0] fl_cur_i,
    input logic [D-1:0] fl_pend_i,
    input logic [D-1:0] data_ev_i,
    output logic busy_o,
    output logic flush_o,
    // Bus engine: idle, job results; the FFh job of one die
    input logic bus_idle_i,
    input logic jres_valid_i,
    input logic jres_reset_i,  // result of an FFh job
    output logic ff_valid_o,
    output logic [IW-1:0] ff_die_o,
    // Sector walker: busy, free-only walks; free queue empty
    input logic wk_busy_i,
    output logic fo_start_o,
    output idn_chan_pkg::idn_chan_op_t fo_cop_o,
    input logic fq_empty_i,
    // TIMEOUT and RESET_DONE events
    output idn_pkg::idn_op_ev_t ev_o,
    output logic ev_valid_o,
    input logic ev_ready_i
);

  import idn_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Channel reset: TIMEOUT event, wait for the bus, flush every context, FFh to each die,
  // wait T_RST, RESET_DONE event.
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

  rcstate_e                 rc_q;
  logic     [       IW-1:0] rc_die_q;  // die that timed out
  logic     [       IW-1:0] rc_cnt_q;  // die being reset
  idn_nop_e                 rc_kind_q;
  logic     [          1:0] rc_pmask_q;
  idn_tag_t [          1:0] rc_tag_q;
  logic     [IDN_TIM_W-1:0] rc_wait_q;
  logic     [       IW-1:0] tmo_die;
  logic                     pf_done;

  always_comb begin
    tmo_die = '0;
    for (int i = D - 1; i >= 0; i--) begin
      if (tmo_i[i]) tmo_die = IW'(i);
    end
  end

  assign busy_o     = (rc_q != RC_IDLE);
  // The flush also waits for every read whose data output ran, and every program or erase
  // whose last confirm was issued, to queue its DATA_DONE: a read interrupted by the reset
  // then has no sector in its slots and runs again whole, and the DATA_DONE of a program or
  // erase on the die comes before RESET_DONE (so before the CUT of its tag).
  assign flush_o    = (rc_q == RC_DRAIN) && bus_idle_i && !wk_busy_i && (data_ev_i == '0);
  assign ev_valid_o = (rc_q == RC_TMO_EV) || (rc_q == RC_DONE_EV);
  assign ff_valid_o = (rc_q == RC_FF);
  assign ff_die_o   = rc_cnt_q;

  always_comb begin
    ev_o            = '0;
    ev_o.ev         = (rc_q == RC_TMO_EV) ? IDN_EV_TIMEOUT : IDN_EV_RESET_DONE;
    ev_o.kind       = rc_kind_q;
    ev_o.ldie       = IDN_LDIE_W'(rc_die_q);
    ev_o.plane_mask = rc_pmask_q;
    ev_o.tag        = rc_tag_q;
    // The timed-out die holds its operation until the flush that follows this event.
    ev_o.retry      = cur_op_i[rc_die_q].retry;
    ev_o.retry_idx  = cur_op_i[rc_die_q].retry_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_q     <= RC_IDLE;
      rc_cnt_q <= '0;
    end else begin
      unique case (rc_q)
        RC_IDLE:   if (|tmo_i) rc_q <= RC_TMO_EV;
        RC_TMO_EV: if (ev_ready_i) rc_q <= RC_DRAIN;
        RC_DRAIN: begin
          if (flush_o) begin
            rc_q     <= RC_FF;
            rc_cnt_q <= '0;
          end
        end
        RC_FF:     if (bus_idle_i) rc_q <= RC_FF_RUN;
        RC_FF_RUN: begin
          if (jres_valid_i) begin
            if (32'(rc_cnt_q) == D - 1) begin
              rc_q <= RC_WAIT;
            end else begin
              rc_cnt_q <= rc_cnt_q + IW'(1);
              rc_q     <= RC_FF;
            end
          end
        end
        RC_WAIT:   if ((rc_wait_q == '0) && pf_done) rc_q <= RC_DONE_EV;
        default:   if (ev_ready_i) rc_q <= RC_IDLE;  // RC_DONE_EV
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((rc_q == RC_IDLE) && (|tmo_i)) begin
      rc_die_q   <= tmo_die;
      rc_kind_q  <= cur_op_i[tmo_die].kind;
      rc_pmask_q <= cur_op_i[tmo_die].plane_mask;
      rc_tag_q   <= cur_op_i[tmo_die].tag;
    end
    if (rc_q == RC_FF_RUN) begin
      rc_wait_q <= t_rst_i;
    end else if (rc_wait_q != '0) begin
      rc_wait_q <= rc_wait_q - IDN_TIM_W'(1);
    end
  end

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

  logic    [PF_N-1:0] pf_q;  // bit 2d: running program of die d, 2d+1: its pending one
  logic               pf_v_q;  // pf_op_q holds the next program to walk
  idn_op_t            pf_op_q;
  logic    [PF_W-1:0] pf_idx;
  logic    [  IW-1:0] pf_die;
  logic               pf_ld;

  always_comb begin
    pf_idx = '0;
    for (int i = PF_N - 1; i >= 0; i--) begin
      if (pf_q[i]) pf_idx = PF_W'(i);
    end
  end

  assign pf_die     = IW'(pf_idx >> 1);
  assign pf_ld      = (pf_q != '0) && !pf_v_q;
  assign fo_start_o = pf_v_q && !wk_busy_i;
  assign pf_done    = (pf_q == '0) && !pf_v_q && !wk_busy_i && fq_empty_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_q   <= '0;
      pf_v_q <= 1'b0;
    end else if (flush_o) begin
      for (int unsigned d = 0; d < D; d++) begin
        pf_q[2*d]   <= fl_cur_i[d];
        pf_q[2*d+1] <= fl_pend_i[d];
      end
    end else begin
      if (pf_ld) pf_q[pf_idx] <= 1'b0;
      if (pf_ld) pf_v_q <= 1'b1;
      else if (fo_start_o) pf_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_ld) pf_op_q <= pf_idx[0] ? pend_op_i[pf_die] : cur_op_i[pf_die];
  end

  always_comb begin
    fo_cop_o    = '0;
    fo_cop_o.op = pf_op_q;
  end

`ifndef SYNTHESIS
  // At RESET_DONE the sequencer holds no program slot: every flushed program was walked
  // and every queued slot freed.
  a_reset_done_no_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rc_q == RC_DONE_EV) |-> (pf_q == '0) && !pf_v_q && !wk_busy_i && fq_empty_i);
  a_pf_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pf_q != '0) || pf_v_q |-> (rc_q == RC_FF) || (rc_q == RC_FF_RUN) || (rc_q == RC_WAIT));
  a_reset_wait_jres :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jres_reset_i |-> (rc_q == RC_FF_RUN));
`endif

endmodule
