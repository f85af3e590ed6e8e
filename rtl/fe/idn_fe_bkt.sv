// idn_fe_bkt: token bucket of a ring's bandwidth regulator (read or program data).
// Function: a signed level in bytes with IDN_BKT_FRAC_W fraction bits. Every cycle the
//   level gains rate_i and loses the charge of a dispatched command, and saturates at
//   burst_i: level' = min(burst, level + rate - charge). A command may be charged while the
//   level is at least zero (credit then debt): the charge may take the level below zero,
//   never below minus the largest charge, so the level never wraps. While en_i is low the
//   level is held at the burst limit and no charge applies (a ring enabled again starts
//   with a full burst).
// Latency: rate, burst and enable are registered, then the step (rate minus charge) and
//   the saturation limit (burst minus step) are registered, then the level: a charge or a
//   register change reaches the level 3 cycles after it is presented. elig_o is a
//   registered flag (level at least zero, or disabled), held low while a charge is on its
//   way to the level.
// Handshakes: chg_valid_i is a pulse, only while elig_o is high.
module idn_fe_bkt #(
    localparam int unsigned RATE_W  = idn_pkg::IDN_BKT_RATE_W,
    localparam int unsigned BURST_W = idn_pkg::IDN_BKT_BURST_W,
    localparam int unsigned CHG_W   = idn_pkg::IDN_BKT_CHG_W,
    localparam int unsigned FRAC_W  = idn_pkg::IDN_BKT_FRAC_W
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Registers
    input  logic               en_i,
    input  logic [ RATE_W-1:0] rate_i,       // bytes per cycle, FRAC_W fraction bits
    input  logic [BURST_W-1:0] burst_i,      // bytes
    // Charge of a dispatched command
    input  logic               chg_valid_i,
    input  logic [  CHG_W-1:0] chg_i,        // bytes
    // A command of this bucket may be dispatched
    output logic               elig_o
);

  // Integer part of the level: sign, burst and one bit of margin so that the saturation
  // limit (burst plus the largest charge) and every sum fit without overflow.
  localparam int unsigned INT_W = BURST_W + 2;
  localparam int unsigned LVL_W = INT_W + FRAC_W;

  if ((CHG_W >= BURST_W + 1) || (RATE_W > BURST_W + FRAC_W)) begin : g_check_widths
    $fatal(1, "idn_fe_bkt: charge or rate wider than the level allows");
  end

  typedef logic signed [LVL_W-1:0] lvl_t;

  // Stage 0: registered inputs
  logic               en_q;
  logic [ RATE_W-1:0] rate_q;
  logic [BURST_W-1:0] burst_q;
  logic               chg_q;  // charge valid
  logic [  CHG_W-1:0] chg_amt_q;
  // Stage 1: step and limit
  logic               en1_q;
  logic               chg1_q;
  lvl_t               step_q;  // rate minus charge
  lvl_t               cap_q;  // burst limit
  lvl_t               lim_q;  // level above which level + step exceeds the burst limit
  // Stage 2: level
  lvl_t               lvl_q;
  logic               elig_q;
  lvl_t               lvl_d;

  lvl_t               rate_x;
  lvl_t               chg_x;
  lvl_t               cap_x;

  assign rate_x = lvl_t'(rate_q);
  assign chg_x  = chg_q ? (lvl_t'(chg_amt_q) <<< FRAC_W) : lvl_t'(0);
  assign cap_x  = lvl_t'(burst_q) <<< FRAC_W;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q   <= 1'b0;
      chg_q  <= 1'b0;
      en1_q  <= 1'b0;
      chg1_q <= 1'b0;
    end else begin
      en_q   <= en_i;
      chg_q  <= chg_valid_i && en_i;
      en1_q  <= en_q;
      chg1_q <= chg_q;
    end
  end

  // Rate, burst and charge are data: the enables and valid bits above qualify them. They
  // are reset as well so that a level computed from them is known from the first cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q    <= '0;
      burst_q   <= '0;
      chg_amt_q <= '0;
      step_q    <= '0;
      cap_q     <= '0;
      lim_q     <= '0;
    end else begin
      rate_q  <= rate_i;
      burst_q <= burst_i;
      if (chg_valid_i) begin
        chg_amt_q <= chg_i;
      end
      step_q <= rate_x - chg_x;
      cap_q  <= cap_x;
      // burst - (rate - charge): one three-input add, in parallel with the step.
      lim_q  <= cap_x + chg_x - rate_x;
    end
  end

  // One adder and one compare in parallel: level + step > burst  <=>  level > limit.
  always_comb begin
    if (!en1_q) begin
      lvl_d = cap_q;
    end else if (lvl_q > lim_q) begin
      lvl_d = cap_q;
    end else begin
      lvl_d = lvl_q + step_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lvl_q  <= '0;
      elig_q <= 1'b1;
    end else begin
      lvl_q  <= lvl_d;
      elig_q <= !en1_q || !lvl_d[LVL_W-1];
    end
  end

  // A charge still in stage 0 or 1 has not reached the level.
  assign elig_o = elig_q && !chg_q && !chg1_q;

`ifndef SYNTHESIS
  localparam lvl_t LVL_MIN = -(lvl_t'(1) <<< (CHG_W + FRAC_W));

  a_chg_elig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chg_valid_i |-> elig_o);
  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lvl_q >= LVL_MIN);
  // The level stays at or below the burst limit it was computed with (a lowered limit
  // applies in one step).
  a_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lvl_q <= $past(cap_q));
`endif

endmodule
