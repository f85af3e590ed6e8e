// idn_lane_cascade: the sub-LFSR sections of one lane with the encoder cascade control.
// Function: NSEC = T_MAX sections (section i: M_(2i+1)). Syndrome mode: a decode block is
//   copied into one register per group of BCAST_GRP sections (fan-out) and every section
//   takes it the next cycle, each from its own state (no cross-section signal). Encoder
//   message phase: the sections form the IIR cascade 1/M_1 ... 1/M_(2T_MAX-1) with one
//   register stage per section (systolic skew): section i takes section i-1's output
//   block one cycle later, steered by a token chain (valid, first, last). At the last
//   message block each section loads its FIR state. Parity phase: the sections t-1 .. 0
//   run as FIR filters M_i, top input held at zero (t-select one-hot), FIR_GRP sections
//   per register stage; the output of section 0 is the parity stream.
// Latency: decode block to section state 2 cycles; message block into section i at
//   i cycles after msg_valid_i; parity block out ceil((t)/FIR_GRP) cycles after fir_go_i.
// Handshakes: none; the lane never overlaps decode blocks with message tokens.
module idn_lane_cascade #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned P = CFG.LANE_W,
    localparam int unsigned M = CFG.GF_M,
    localparam int unsigned NSEC = CFG.T_MAX
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Syndrome mode: one received block, broadcast to every section
    input  logic                   dec_valid_i,
    input  logic                   dec_first_i,
    input  logic [   P-1:0]        dec_blk_i,
    output logic                   dec_busy_o,   // a decode block is in the copy stage
    // Encoder message phase: one message block into section 0
    input  logic                   msg_valid_i,
    input  logic                   msg_first_i,
    input  logic                   msg_last_i,
    input  logic [   P-1:0]        msg_blk_i,
    output logic                   tok_busy_o,   // message tokens in sections 1..NSEC-1
    output logic [NSEC-1:0]        tok_last_o,   // last message block in section i now
    // Encoder parity phase
    input  logic                   fir_go_i,     // launch one parity block at the top
    input  logic [NSEC-1:0]        fir_tsel_i,   // one-hot: section t-1 is the top
    output logic                   par_valid_o,
    output logic [   P-1:0]        par_blk_o,
    // Section states (low M bits of each output block register)
    output logic [NSEC-1:0][M-1:0] state_o
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_lane_cascade: illegal configuration");
  end
  if (!idn_lane_tab_pkg::lt_has_table(CFG)) begin : g_check_tab
    $fatal(1, "idn_lane_cascade: no generated table for this field, lane width and T_MAX");
  end

  localparam int unsigned BCAST_GRP = 8;  // sections fed by one copy of a decode block
  localparam int unsigned NBG = (NSEC + BCAST_GRP - 1) / BCAST_GRP;
  localparam int unsigned FIR_GRP = 2;  // FIR sections between two register stages
  localparam int unsigned NFG = (NSEC + FIR_GRP - 1) / FIR_GRP;

  localparam idn_lane_tab_pkg::lt_tap_t SEC_TAP = idn_lane_tab_pkg::lt_sec_tap(CFG);
  localparam idn_lane_tab_pkg::lt_h_t SEC_H = idn_lane_tab_pkg::lt_sec_h(CFG);
  localparam idn_lane_tab_pkg::lt_g_t SEC_G = idn_lane_tab_pkg::lt_sec_g(CFG);

  // ---------------------------------------------------------------------------------------
  // Decode block copies (one per group of sections; registered fan-out)
  // ---------------------------------------------------------------------------------------
  logic [NBG-1:0]        dcp_v_q;
  logic [NBG-1:0]        dcp_first_q;
  logic [NBG-1:0][P-1:0] dcp_blk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcp_v_q     <= '0;
      dcp_first_q <= '0;
    end else begin
      dcp_v_q     <= {NBG{dec_valid_i}};
      dcp_first_q <= {NBG{dec_valid_i && dec_first_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_i) begin
      dcp_blk_q <= {NBG{dec_blk_i}};
    end
  end

  assign dec_busy_o = dcp_v_q[0];

  // ---------------------------------------------------------------------------------------
  // Message token chain: token i marks the block that section i processes this cycle.
  // ---------------------------------------------------------------------------------------
  logic [NSEC-1:0] tok_v;
  logic [NSEC-1:0] tok_first;
  logic [NSEC-1:0] tok_last;
  logic [NSEC-1:0] tok_v_q;
  logic [NSEC-1:0] tok_first_q;
  logic [NSEC-1:0] tok_last_q;

  always_comb begin
    tok_v        = tok_v_q;
    tok_first    = tok_first_q;
    tok_last     = tok_last_q;
    tok_v[0]     = msg_valid_i;
    tok_first[0] = msg_first_i;
    tok_last[0]  = msg_last_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_v_q     <= '0;
      tok_first_q <= '0;
      tok_last_q  <= '0;
    end else begin
      tok_v_q     <= {tok_v[NSEC-2:0], 1'b0};
      tok_first_q <= {tok_first[NSEC-2:0], 1'b0};
      tok_last_q  <= {tok_last[NSEC-2:0], 1'b0};
    end
  end

  assign tok_busy_o = |tok_v_q;
  assign tok_last_o = tok_v & tok_last;

  // ---------------------------------------------------------------------------------------
  // Sections and FIR groups
  // ---------------------------------------------------------------------------------------
  logic [NSEC-1:0][P-1:0] iir_q;
  logic [NSEC-1:0][P-1:0] fir_in;
  logic [NSEC-1:0][P-1:0] fir_out;
  logic [NSEC-1:0]        fir_en;
  logic [ NFG-1:0]        fgo_v_q;  // group output register valid
  logic [ NFG-1:0][P-1:0] fgo_blk_q;
  logic [ NFG-1:0]        fg_v;  // group processes a parity block this cycle

  for (genvar i = 0; i < NSEC; i++) begin : g_sec
    localparam int unsigned BG = i / BCAST_GRP;
    localparam int unsigned FG = i / FIR_GRP;
    localparam bit FIR_TOP = ((i % FIR_GRP) == FIR_GRP - 1) || (i == NSEC - 1);
    logic         iir_en;
    logic         iir_first;
    logic [P-1:0] iir_in;
    logic [P-1:0] msg_in;

    if (i == 0) begin : g_in0
      assign msg_in = msg_blk_i;
    end else begin : g_in
      assign msg_in = iir_q[i-1];
    end

    assign iir_en    = dcp_v_q[BG] || tok_v[i];
    assign iir_first = dcp_v_q[BG] ? dcp_first_q[BG] : tok_first[i];
    assign iir_in    = dcp_v_q[BG] ? dcp_blk_q[BG] : msg_in;

    // FIR input: the group above (registered) at the top of a group, else the section above.
    if (FIR_TOP && (FG + 1 < NFG)) begin : g_ftop
      assign fir_in[i] = fgo_blk_q[FG+1];
    end else if (FIR_TOP) begin : g_fcap
      assign fir_in[i] = '0;  // top of the cascade: only ever the t-selected section
    end else begin : g_fmid
      assign fir_in[i] = fir_out[i+1];
    end
    assign fir_en[i] = fg_v[FG];

    idn_lane_sec #(
        .P  (P),
        .M  (M),
        .TAP(SEC_TAP[i][M-1:0]),
        .H  (SEC_H[i][P-1:0]),
        .G  (SEC_G[i][P*M-1:0])
    ) u_sec (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .iir_en_i   (iir_en),
        .iir_first_i(iir_first),
        .iir_in_i   (iir_in),
        .iir_q_o    (iir_q[i]),
        .fir_load_i (tok_v[i] && tok_last[i]),
        .fir_en_i   (fir_en[i]),
        .fir_zero_i (fir_tsel_i[i]),
        .fir_in_i   (fir_in[i]),
        .fir_out_o  (fir_out[i])
    );

    assign state_o[i] = iir_q[i][M-1:0];
  end

  // A group runs when the parity wave comes from the group above or starts in it.
  for (genvar g = 0; g < NFG; g++) begin : g_fgrp
    localparam int unsigned LO = g * FIR_GRP;
    localparam int unsigned HI = (LO + FIR_GRP - 1 < NSEC) ? LO + FIR_GRP - 1 : NSEC - 1;
    logic from_above;
    if (g + 1 < NFG) begin : g_above
      assign from_above = fgo_v_q[g+1];
    end else begin : g_top
      assign from_above = 1'b0;
    end
    assign fg_v[g] = from_above || (fir_go_i && (|fir_tsel_i[HI:LO]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fgo_v_q <= '0;
    end else begin
      fgo_v_q <= fg_v;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NFG; g++) begin
      if (fg_v[g]) begin
        fgo_blk_q[g] <= fir_out[g*FIR_GRP];
      end
    end
  end

  assign par_valid_o = fgo_v_q[0];
  assign par_blk_o   = fgo_blk_q[0];

`ifndef SYNTHESIS
  // A section never takes a decode block and a message block in the same cycle.
  for (genvar i = 0; i < NSEC; i++) begin : g_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(dcp_v_q[i/BCAST_GRP] && tok_v[i]));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fir_tsel_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fir_go_i |-> $onehot(fir_tsel_i));
`endif

endmodule
