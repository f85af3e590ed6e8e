// idn_lane_syn: syndromes and clean flag from the final section states of one sector.
// Function: S_j for j = 1 .. 2*T_MAX, each one constant basis-transformer matrix applied to
//   the state of the section of the odd part o of j (S_(o 2^k) = S_o^(2^k): the squarings
//   are merged into the matrix). Syndromes above 2t are forced to zero. Clean: every state
//   bit that carries the remainder (the low deg M_(2i+1) bits of the sections below t) is
//   zero; the basis transformers are invertible on those bits, so this equals S_1..S_2t = 0.
// Latency: combinational (the lane registers the result).
// Handshakes: none.
module idn_lane_syn #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned M = CFG.GF_M,
    localparam int unsigned NSEC = CFG.T_MAX
) (
    input  logic            [  NSEC-1:0][M-1:0] state_i,
    input  idn_pkg::idn_t_t                     t_i,
    output logic            [2*NSEC-1:0][M-1:0] syn_o,
    output logic                                clean_o
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_lane_syn: illegal configuration");
  end
  if (!idn_lane_tab_pkg::lt_has_table(CFG)) begin : g_check_tab
    $fatal(1, "idn_lane_syn: no generated table for this field, lane width and T_MAX");
  end

  localparam idn_lane_tab_pkg::lt_bt_t SYN_BT = idn_lane_tab_pkg::lt_syn_bt(CFG);
  localparam idn_lane_tab_pkg::lt_deg_t SEC_DEG = idn_lane_tab_pkg::lt_sec_deg(CFG);

  // Section of syndrome index j (S_(j+1)): odd part o of j+1, section (o-1)/2.
  function automatic int unsigned syn_sec(int unsigned j);
    int unsigned o;
    o = j + 1;
    while ((o % 2) == 0) o = o / 2;
    return (o - 1) / 2;
  endfunction

  logic [NSEC-1:0] sec_used;
  logic [NSEC-1:0] sec_zero;

  // Column k of a basis transformer with rows BT[r*M +: M] (elaboration only)
  function automatic logic [M-1:0][M-1:0] bt_cols(logic [M*M-1:0] bt);
    logic [M-1:0][M-1:0] c;
    logic [M-1:0] col;
    for (int unsigned k = 0; k < M; k++) begin
      for (int unsigned r = 0; r < M; r++) begin
        col[r] = bt[r*M+k];
      end
      c[k] = col;
    end
    return c;
  endfunction

  // Each syndrome is the matrix times the state, summed by columns: state bit k adds
  // column k. The same XOR matrix as one parity per row, written so that a simulator
  // evaluates M word operations per syndrome.
  for (genvar j = 0; j < 2 * NSEC; j++) begin : g_syn
    localparam int unsigned SEC = syn_sec(j);
    localparam logic [M-1:0][M-1:0] BT_COL = bt_cols(SYN_BT[j][M*M-1:0]);
    logic [M-1:0] s;
    always_comb begin
      s = '0;
      for (int unsigned k = 0; k < M; k++) begin
        s ^= {M{state_i[SEC][k]}} & BT_COL[k];
      end
    end
    assign syn_o[j] = (8'(j) < {t_i, 1'b0}) ? s : '0;
  end

  for (genvar i = 0; i < NSEC; i++) begin : g_clean
    localparam int unsigned DEG = 32'(SEC_DEG[i]);
    localparam logic [M-1:0] DEG_MASK = M'((1 << DEG) - 1);
    assign sec_used[i] = (idn_pkg::idn_t_t'(i) < t_i);
    assign sec_zero[i] = ((state_i[i] & DEG_MASK) == '0);
  end

  assign clean_o = &(sec_zero | ~sec_used);

endmodule
