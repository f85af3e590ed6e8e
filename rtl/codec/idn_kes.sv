// idn_kes: one key equation solver, folded t-iteration inversionless Berlekamp-Massey.
// Function: from S_1 .. S_2t of one sector (syn_i) computes the error locator sigma(x) and
//   its linear complexity L in t iterations (the discrepancies of odd iterations are zero
//   for binary BCH), and returns the reversed locator loc[j] = sigma_(L-j) (a nonzero
//   multiple of x^L sigma(1/x)), deg = L and deg_over_t = (L > t). SOLVER_PE processing
//   elements serve the t+1 coefficients in P = ceil((t+1)/W) passes per iteration, the
//   high coefficients first so the low ones still hold the previous iteration's values.
//   The discrepancy of iteration r+1 is formed by look-ahead from two partial sums of
//   iteration r-1 (see doc/codec.rst), so no multiplier sits behind another in a cycle
//   and an iteration takes exactly P cycles.
// Latency: accept to loc_valid_o t*P + 2 cycles (one load cycle, t*P iteration cycles,
//   one output cycle). Each sector brings its own t and context.
// Handshakes: syn_i valid/ready (ready only while idle); loc_o valid/ready from a register.
module idn_kes #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type syn_job_t = logic,
    parameter type loc_job_t = logic
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // Syndromes of one sector
    input  syn_job_t syn_i,
    input  logic     syn_valid_i,
    output logic     syn_ready_o,
    // Reversed locator
    output loc_job_t loc_o,
    output logic     loc_valid_o,
    input  logic     loc_ready_i
);

  localparam int unsigned M = CFG.GF_M;
  localparam int unsigned TM = CFG.T_MAX;
  localparam int unsigned W = CFG.SOLVER_PE;
  localparam int unsigned NC = TM + 1;  // locator coefficients 0 .. TM
  localparam int unsigned PMAX = (NC + W - 1) / W;  // passes per iteration at TM
  localparam int unsigned LEN_W = idn_pkg::IDN_T_W + 1;  // L <= 2t - 1
  // Syndrome shift register: entry u holds S_(2r + 2TM + 5 - u) in iteration r, so the
  // processing element of coefficient i reads entry 2TM + i = S_(2r+5-i). Entries below
  // Z_LO always hold zero (indices above 2TM) and are not stored.
  localparam int unsigned Z_LO = 5;
  localparam int unsigned Z_HI = 3 * TM;
  localparam int unsigned Z_WIN = 2 * TM;

  typedef logic [M-1:0] gf_t;

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_kes: illegal configuration");
  end
  if (PMAX > 2) begin : g_check_fold
    $fatal(1, "idn_kes: t_max + 1 must fit two passes of SOLVER_PE elements");
  end
  if (W > NC) begin : g_check_pe
    $fatal(1, "idn_kes: SOLVER_PE must not exceed t_max + 1");
  end
  if (CFG.T_MIN < 2) begin : g_check_tmin
    $fatal(1, "idn_kes: the initial discrepancies read S_1 .. S_3, t must be at least 2");
  end

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_RUN  = 2'd1,
    ST_FIN  = 2'd2
  } state_e;

  state_e state_q;
  state_e state_d;
  // Sector
  idn_pkg::idn_dec_ctx_t ctx_q;
  logic [idn_pkg::IDN_T_W-1:0] t_q;
  logic two_pass_q;  // P = 2 for this sector's t
  // Iteration control
  logic [idn_pkg::IDN_T_W-1:0] r_q;  // iteration index
  logic hp_q;  // pass index, counts down (1 = high coefficients)
  // Polynomials and syndromes
  gf_t [NC-1:0] sig_q;  // sigma^(r)
  gf_t [NC-1:0] lam_q;  // lambda^(r) (the auxiliary polynomial)
  gf_t [Z_HI:Z_LO] z_q;
  // Scalars of iteration r (see the header for their meaning)
  gf_t delta_q;  // delta^(r)
  gf_t gamma_q;  // gamma^(r)
  gf_t gp_q;  // gamma^(r-1)
  gf_t dp_q;  // delta^(r-1)
  gf_t bsum_q;  // B^(r) = sum lambda_(i-1) S_(2r+3-i)
  gf_t c1_q;  // gamma^(r) gamma^(r-1)
  gf_t c2_q;  // gamma^(r) delta^(r-1)
  gf_t acc_a_q;  // A2: sum sigma_i S_(2r+5-i), by passes
  gf_t acc_b_q;  // B2: sum lambda_(i-1) S_(2r+5-i), by passes
  gf_t a_nx_q;  // A^(r), held from the first to the last pass
  gf_t dlt_nx_q;  // delta^(r+1), held likewise
  logic [LEN_W-1:0] len_q;  // L^(r)
  // Output
  loc_job_t out_q;
  logic out_valid_q;

  // ---------------------------------------------------------------------------------------
  // Pass and iteration control
  // ---------------------------------------------------------------------------------------
  logic accept;
  logic first_pass;
  logic last_pass;
  logic last_iter;
  logic commit;  // end of an iteration
  logic fin_load;  // result into the output register
  logic two_pass_in;

  assign syn_ready_o = (state_q == ST_IDLE);
  assign accept      = syn_valid_i && syn_ready_o;
  assign two_pass_in = (PMAX > 1) && (32'(syn_i.ctx.job.t) + 1 > W);
  assign first_pass  = two_pass_q ? hp_q : 1'b1;
  assign last_pass   = two_pass_q ? !hp_q : 1'b1;
  assign last_iter   = (r_q == t_q - 1'b1);
  assign commit      = (state_q == ST_RUN) && last_pass;
  assign fin_load    = (state_q == ST_FIN) && (!out_valid_q || loc_ready_i);

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: if (accept) state_d = ST_RUN;
      ST_RUN:  if (commit && last_iter) state_d = ST_FIN;
      ST_FIN:  if (fin_load) state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Processing elements. PE w serves coefficient i = w (low pass) or W + w (high pass).
  // ---------------------------------------------------------------------------------------
  logic upd;  // iteration r replaces lambda by x sigma and gamma by delta

  assign upd = (delta_q != '0) && (len_q <= LEN_W'(r_q));

  gf_t  [W-1:0] pe_sig;  // sigma^(r+1)_i
  gf_t  [W-1:0] pe_lam;  // lambda^(r+1)_i
  gf_t  [W-1:0] pe_pa;  // sigma_i S_(2r+5-i)
  gf_t  [W-1:0] pe_pb;  // lambda_(i-1) S_(2r+5-i)
  logic [W-1:0] pe_used;  // coefficient i exists in this pass

  for (genvar w = 0; w < W; w++) begin : g_pe
    localparam int unsigned ILO = w;
    localparam int unsigned IHI = W + w;
    gf_t  s_i;
    gf_t  s_im1;
    gf_t  l_im1;
    gf_t  l_im2;
    gf_t  syn;
    gf_t  m_gs;
    gf_t  m_dl;

    // Operand selection by pass (a 2:1 multiplexer when the fold is used)
    gf_t  lo_s_i;
    gf_t  lo_s_im1;
    gf_t  lo_l_im1;
    gf_t  lo_l_im2;
    gf_t  lo_syn;
    gf_t  hi_s_i;
    gf_t  hi_s_im1;
    gf_t  hi_l_im1;
    gf_t  hi_l_im2;
    gf_t  hi_syn;
    logic hi_used;

    assign lo_s_i = sig_q[ILO];
    assign lo_syn = z_q[Z_WIN+ILO];
    if (ILO >= 1) begin : g_lo1
      assign lo_s_im1 = sig_q[ILO-1];
      assign lo_l_im1 = lam_q[ILO-1];
    end else begin : g_lo1_none
      assign lo_s_im1 = '0;
      assign lo_l_im1 = '0;
    end
    if (ILO >= 2) begin : g_lo2
      assign lo_l_im2 = lam_q[ILO-2];
    end else begin : g_lo2_none
      assign lo_l_im2 = '0;
    end
    if (PMAX > 1 && IHI < NC) begin : g_hi
      assign hi_used  = 1'b1;
      assign hi_s_i   = sig_q[IHI];
      assign hi_s_im1 = sig_q[IHI-1];
      assign hi_l_im1 = lam_q[IHI-1];
      assign hi_l_im2 = lam_q[IHI-2];
      assign hi_syn   = z_q[Z_WIN+IHI];
    end else begin : g_hi_none
      assign hi_used  = 1'b0;
      assign hi_s_i   = '0;
      assign hi_s_im1 = '0;
      assign hi_l_im1 = '0;
      assign hi_l_im2 = '0;
      assign hi_syn   = '0;
    end

    assign pe_used[w] = hp_q ? hi_used : 1'b1;
    assign s_i        = hp_q ? hi_s_i : lo_s_i;
    assign s_im1      = hp_q ? hi_s_im1 : lo_s_im1;
    assign l_im1      = hp_q ? hi_l_im1 : lo_l_im1;
    assign l_im2      = hp_q ? hi_l_im2 : lo_l_im2;
    assign syn        = hp_q ? hi_syn : lo_syn;

    idn_gf_mul #(
        .M(M)
    ) u_mul_gs (
        .a_i(gamma_q),
        .b_i(s_i),
        .p_o(m_gs)
    );
    idn_gf_mul #(
        .M(M)
    ) u_mul_dl (
        .a_i(delta_q),
        .b_i(l_im1),
        .p_o(m_dl)
    );
    idn_gf_mul #(
        .M(M)
    ) u_mul_pa (
        .a_i(s_i),
        .b_i(syn),
        .p_o(pe_pa[w])
    );
    idn_gf_mul #(
        .M(M)
    ) u_mul_pb (
        .a_i(l_im1),
        .b_i(syn),
        .p_o(pe_pb[w])
    );

    assign pe_sig[w] = m_gs ^ m_dl;
    assign pe_lam[w] = upd ? s_im1 : l_im2;
  end

  // Partial sums of this pass: one XOR tree over the W products
  gf_t a_pass;
  gf_t b_pass;

  always_comb begin
    a_pass = '0;
    b_pass = '0;
    for (int unsigned w = 0; w < W; w++) begin
      a_pass ^= pe_used[w] ? pe_pa[w] : '0;
      b_pass ^= pe_used[w] ? pe_pb[w] : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scalar look-ahead, evaluated in the first pass from the completed sums of iteration r-1
  //   A^(r)       = gamma^(r-1) A2^(r-1) + delta^(r-1) B2^(r-1)
  //   delta^(r+1) = c1 A2^(r-1) + c2 B2^(r-1) + delta^(r) B^(r)
  //   B^(r+1)     = upd ? A^(r) : B^(r)
  // ---------------------------------------------------------------------------------------
  gf_t m_gp_a;
  gf_t m_dp_b;
  gf_t m_c1_a;
  gf_t m_c2_b;
  gf_t m_d_b;
  gf_t gam_next;
  gf_t m_c1n;
  gf_t m_c2n;
  gf_t a_cur;
  gf_t dlt_cur;
  gf_t a_sel;
  gf_t dlt_sel;

  idn_gf_mul #(
      .M(M)
  ) u_mul_gp_a (
      .a_i(gp_q),
      .b_i(acc_a_q),
      .p_o(m_gp_a)
  );
  idn_gf_mul #(
      .M(M)
  ) u_mul_dp_b (
      .a_i(dp_q),
      .b_i(acc_b_q),
      .p_o(m_dp_b)
  );
  idn_gf_mul #(
      .M(M)
  ) u_mul_c1_a (
      .a_i(c1_q),
      .b_i(acc_a_q),
      .p_o(m_c1_a)
  );
  idn_gf_mul #(
      .M(M)
  ) u_mul_c2_b (
      .a_i(c2_q),
      .b_i(acc_b_q),
      .p_o(m_c2_b)
  );
  idn_gf_mul #(
      .M(M)
  ) u_mul_d_b (
      .a_i(delta_q),
      .b_i(bsum_q),
      .p_o(m_d_b)
  );
  idn_gf_mul #(
      .M(M)
  ) u_mul_c1n (
      .a_i(gam_next),
      .b_i(gamma_q),
      .p_o(m_c1n)
  );
  idn_gf_mul #(
      .M(M)
  ) u_mul_c2n (
      .a_i(gam_next),
      .b_i(delta_q),
      .p_o(m_c2n)
  );

  assign gam_next = upd ? delta_q : gamma_q;
  assign a_cur    = m_gp_a ^ m_dp_b;
  assign dlt_cur  = m_c1_a ^ m_c2_b ^ m_d_b;
  assign a_sel    = first_pass ? a_cur : a_nx_q;
  assign dlt_sel  = first_pass ? dlt_cur : dlt_nx_q;

  // ---------------------------------------------------------------------------------------
  // Registers of the iteration
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q        <= '0;
      hp_q       <= 1'b0;
      two_pass_q <= 1'b0;
    end else if (accept) begin
      r_q        <= '0;
      two_pass_q <= two_pass_in;
      hp_q       <= two_pass_in;
    end else if (state_q == ST_RUN) begin
      if (commit) begin
        r_q  <= r_q + 1'b1;
        hp_q <= two_pass_q;
      end else begin
        hp_q <= 1'b0;
      end
    end
  end

  // Sector registers and scalars (datapath: enabled, not reset)
  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_q   <= syn_i.ctx;
      t_q     <= syn_i.ctx.job.t;
      delta_q <= syn_i.syn[0];  // delta^(0) = S_1
      gamma_q <= gf_t'(1);
      gp_q    <= gf_t'(1);
      dp_q    <= '0;
      bsum_q  <= syn_i.syn[1];  // B^(0) = S_2
      c1_q    <= gf_t'(1);
      c2_q    <= '0;
      acc_a_q <= syn_i.syn[2];  // so that A^(0) = S_3
      acc_b_q <= '0;
      len_q   <= '0;
    end else if (state_q == ST_RUN) begin
      acc_a_q <= first_pass ? a_pass : (acc_a_q ^ a_pass);
      acc_b_q <= first_pass ? b_pass : (acc_b_q ^ b_pass);
      if (first_pass) begin
        a_nx_q   <= a_cur;
        dlt_nx_q <= dlt_cur;
      end
      if (commit) begin
        delta_q <= dlt_sel;
        gamma_q <= gam_next;
        gp_q    <= gamma_q;
        dp_q    <= delta_q;
        c1_q    <= m_c1n;
        c2_q    <= m_c2n;
        bsum_q  <= upd ? a_sel : bsum_q;
        len_q   <= upd ? (LEN_W'(2) * LEN_W'(r_q) + 1'b1 - len_q) : len_q;
      end
    end
  end

  // Coefficient banks: coefficient i is written by PE (i mod W) in pass (i / W)
  for (genvar i = 0; i < NC; i++) begin : g_coef
    localparam int unsigned PW = i % W;
    localparam bit PH = (i >= W);
    always_ff @(posedge clk_i) begin
      if (accept) begin
        sig_q[i] <= (i == 0) ? gf_t'(1) : '0;
        lam_q[i] <= (i == 0) ? gf_t'(1) : '0;
      end else if ((state_q == ST_RUN) && (hp_q == PH)) begin
        sig_q[i] <= pe_sig[PW];
        lam_q[i] <= pe_lam[PW];
      end
    end
  end

  // Syndrome shift register: two places per iteration
  for (genvar u = Z_LO; u <= Z_HI; u++) begin : g_z
    gf_t load_val;
    gf_t shift_val;
    // S_(2TM+5-u) for 1 <= 2TM+5-u <= 2TM, zero above
    if (u <= Z_WIN + 4) begin : g_load
      assign load_val = syn_i.syn[Z_WIN+4-u];
    end else begin : g_load_zero
      assign load_val = '0;
    end
    if (u >= Z_LO + 2) begin : g_shift
      assign shift_val = z_q[u-2];
    end else begin : g_shift_zero
      assign shift_val = '0;
    end
    always_ff @(posedge clk_i) begin
      if (accept) begin
        z_q[u] <= load_val;
      end else if (commit) begin
        z_q[u] <= shift_val;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output: reversed locator loc[j] = sigma_(L-j), a logarithmic shifter of the coefficient
  // vector reversed at TM by TM - L places
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SH_W = $clog2(NC);

  gf_t      [   NC-1:0] rev;
  gf_t      [   NC-1:0] shifted;
  logic     [LEN_W-1:0] sh_amt;
  logic                 over_t;
  loc_job_t             fin;

  assign over_t = (len_q > LEN_W'(t_q));
  assign sh_amt = LEN_W'(TM) - len_q;

  always_comb begin
    for (int unsigned j = 0; j < NC; j++) begin
      rev[j] = sig_q[TM-j];
    end
    shifted = rev;
    for (int unsigned s = 0; s < SH_W; s++) begin
      if (sh_amt[s]) begin
        for (int unsigned j = 0; j < NC; j++) begin
          shifted[j] = (j + (1 << s) < NC) ? shifted[j+(1<<s)] : '0;
        end
      end
    end
  end

  always_comb begin
    fin            = '0;
    fin.ctx        = ctx_q;
    fin.deg_over_t = over_t;
    fin.deg        = (len_q > LEN_W'(TM)) ? idn_pkg::IDN_T_W'(TM) : len_q[idn_pkg::IDN_T_W-1:0];
    fin.loc        = over_t ? '0 : shifted;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (fin_load) begin
      out_valid_q <= 1'b1;
    end else if (loc_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_load) begin
      out_q <= fin;
    end
  end

  assign loc_o       = out_q;
  assign loc_valid_o = out_valid_q;

`ifndef SYNTHESIS
  // Output handshake: valid holds and the payload is stable until ready
  a_loc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loc_valid_o && !loc_ready_i |=> loc_valid_o && $stable(
      loc_o
  ));
  // A sector is accepted only while idle, and its t is in range
  a_t_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> (32'(syn_i.ctx.job.t) >= CFG.T_MIN) && (32'(syn_i.ctx.job.t) <= CFG.T_MAX));
  // The iteration count never passes t
  a_iter_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == ST_RUN) |-> (r_q < t_q));
  // Single-pass sectors never take the high pass
  a_one_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ST_RUN) && !two_pass_q |-> !hp_q);
  // No sector is lost: a finished result enters the output register
  a_fin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ST_FIN) && !out_valid_q |-> fin_load);
`endif

endmodule
