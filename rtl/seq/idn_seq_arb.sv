// idn_seq_arb: job arbitration of the channel sequencer.
// Function: chooses the die whose bus job the bus engine takes. While the engine is idle:
//   status polls first, then start jobs, then data outputs, the dies taking turns within a
//   class; another die's data output is held back for T_RHW cycles after a data output
//   ends. At a sector boundary of a data output: only the jobs that may be inserted, the
//   status polls of dies not yet polled at this boundary first (oldest request first), then
//   one start. No request while the channel reset runs.
// Latency: combinational grant from the request flags and the age order; the age order and
//   the T_RHW hold are registered.
// Handshakes: grant_o one-hot, taken by the bus engine in the same cycle (requests are
//   offered only while a grant can be taken at once, so no grant is ever held).
module idn_seq_arb #(
    parameter  idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       D   = CFG.DIES_PER_CH,
    localparam int unsigned       IW  = (D > 1) ? $clog2(D) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // T_RHW in core cycles
    input  logic [idn_pkg::IDN_TIM_W-1:0] t_rhw_i,
    // Requests of the die contexts: valid, data output (long), insertable, status poll
    input  logic [                 D-1:0] req_valid_i,
    input  logic [                 D-1:0] req_long_i,
    input  logic [                 D-1:0] req_ins_i,
    input  logic [                 D-1:0] req_poll_i,
    // Channel reset running: no job is granted
    input  logic                          rc_busy_i,
    // Bus engine state
    input  logic                          bus_idle_i,
    input  logic                          bus_ins_open_i,
    input  logic                          bus_ins_start_ok_i,
    input  logic [                 D-1:0] bus_ins_pdone_i,
    // A data output job ends (its result pulse)
    input  logic                          xfer_end_i,
    // Grant
    output logic [                 D-1:0] grant_o,
    output logic [                IW-1:0] sel_o,
    // An insertable start waits; a status poll of a die not yet polled at this boundary waits
    output logic                          ins_req_o,
    output logic                          ins_poll_o
);

  import idn_pkg::*;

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
  assign arb_req    = req_valid_i & ~(req_long_i &{D{hold}});

  // Job arbitration while the bus engine is idle: status polls first (short, and each ends
  // a finished die's busy phase: a poll is never held behind a program's data input), then
  // start jobs, then data output (dies start their array operations early and fill the bus
  // with data later); within a class the dies take turns. The arbiter sees requests only
  // while a grant can be taken at once (the bus engine accepts in the grant cycle), so no
  // grant is ever held.
  // At a sector boundary of a data output (bus_ins_open_i, also in the result cycle of an
  // inserted job) the arbiter sees only the jobs that may be inserted (the outputting die
  // requests nothing while its job runs), status polls first: a poll is short and ends a
  // finished die's busy phase, so its die gets its next operation (and its operation's
  // OP_DONE reaches the scheduler) one sector after R/B# instead of after the whole output.
  // The bus engine runs the inserted jobs of one boundary back to back, so every die whose
  // poll is due is polled there, each die once (bus_ins_pdone_i: a cache program waiting for
  // ARDY, which polls every POLL_INT with R/B# high, cannot hold the output), and then at
  // most one start (bus_ins_start_ok_i; none before an output's last sector): a start that
  // waits one more boundary adds one sector to an array time of thousands of cycles.
  // The polls of one boundary go oldest request first: a die that has waited longer since
  // its R/B# rose has less of its bound left (one sector's output plus POLL_INT).
  assign arb_en     = bus_idle_i && !rc_busy_i;
  assign arb_short  = arb_req & ~req_long_i;
  assign arb_poll   = arb_req & req_poll_i;
  assign ins_all    = arb_req & req_ins_i;
  assign ins_polls  = ins_all & req_poll_i & ~bus_ins_pdone_i;
  assign ins_starts = ins_all & ~req_poll_i;
  always_comb begin
    if (arb_en) arb_in = (arb_poll != '0) ? arb_poll : ((arb_short != '0) ? arb_short : arb_req);
    else if (bus_ins_open_i && !rc_busy_i)
      arb_in = (ins_polls != '0) ? ins_oldest : (bus_ins_start_ok_i ? ins_starts : '0);
    else arb_in = '0;
  end

  assign ins_req_o  = (ins_starts != '0) && !rc_busy_i;
  assign ins_poll_o = (ins_polls != '0) && !rc_busy_i;

  // Age order of the poll requests (a D x D matrix, updated when a request is raised;
  // simultaneous ones: the lower die first).
  assign pwait      = req_valid_i & req_poll_i;
  assign parr       = pwait & ~pwait_q;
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
    end else if (xfer_end_i) begin
      hold_q <= t_rhw_i;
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
      .gnt_o    (grant_o),
      .gnt_idx_o(sel_o),
      .ack_i    (|grant_o),
      .lock_i   (1'b0)
  );

`ifndef SYNTHESIS
  // While a poll of a die not yet polled at this boundary waits, the inserted job is one.
  a_ins_poll_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o != '0) && !bus_idle_i && (ins_polls != '0) |->
      req_poll_i[sel_o] && !bus_ins_pdone_i[sel_o]);
  // The age order is a strict order: the oldest of the waiting polls is one die.
  a_ins_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ins_polls != '0) |-> $onehot(
      ins_oldest
  ));
  a_ins_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
`endif

endmodule
