// tb_kes: unit bench of the key equation solver pool (idn_kes_pool).
// Feeds the syndromes of the galois vector files and of random error patterns (random t
// per sector, back to back, random output back-pressure), matches the out-of-order results
// by slot and checks: degree = number of errors (up to t), the reversed locator vanishes at
// alpha^j of every error position, is proportional to the galois locator of the vector
// files, and is nonzero at the top. With t + 1 errors only completion is checked. Measures
// the solver cycles of single sectors at t = T_MAX and a middle t.
// Plusargs: +name=<test> +seed=<n> +nrand=<sectors> +bp=<percent ready low>
`include "idn_typedefs.svh"
`timescale 1ns / 100ps
module tb_kes;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)
  localparam int unsigned M = CFG.GF_M;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1ns clk = ~clk;

  syn_job_t syn;
  logic     syn_valid = 1'b0;
  logic     syn_ready;
  loc_job_t loc;
  logic     loc_valid;
  logic     loc_ready = 1'b1;

  idn_kes_pool #(
      .CFG      (CFG),
      .syn_job_t(syn_job_t),
      .loc_job_t(loc_job_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .syn_i      (syn),
      .syn_valid_i(syn_valid),
      .syn_ready_o(syn_ready),
      .loc_o      (loc),
      .loc_valid_o(loc_valid),
      .loc_ready_i(loc_ready)
  );

  string          name;
  int unsigned    seed;
  int unsigned    nrand;
  int unsigned    bp;
  idn_tb_gf       gf;
  idn_tb_bch_case exp_q     [int unsigned];  // by slot
  int unsigned    sent_order[$];
  int unsigned    n_sent;
  int unsigned    n_recv;
  int unsigned    n_ooo;
  int unsigned    n_fail;
  longint         cyc;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(string why);
    $display("IDN-TEST FAIL %s %s", name, why);
    $fatal(1);
  endtask

  function automatic int unsigned nbits(int unsigned t);
    return idn_pkg::idn_stored_bits(CFG, t);
  endfunction

  task automatic send(idn_tb_bch_case c, int unsigned slot);
    syn_job_t s;
    s = '0;
    s.ctx.job.slot = idn_pkg::idn_slot_t'(slot);
    s.ctx.job.t    = idn_pkg::idn_t_t'(c.t);
    s.ctx.job.tag  = idn_pkg::idn_tag_t'(c.id);
    for (int unsigned i = 0; i < 2 * c.t; i++) s.syn[i] = gf_t'(c.syn[i]);
    exp_q[slot] = c;
    sent_order.push_back(slot);
    // inputs change at the falling edge; the transfer happens at the next rising edge
    // with ready high (ready depends on state only)
    @(negedge clk);
    syn       = s;
    syn_valid = 1'b1;
    while (!syn_ready) @(negedge clk);
    @(posedge clk);
    #0.1;
    syn_valid = 1'b0;
    n_sent++;
  endtask

  function automatic void check(loc_job_t r);
    idn_tb_bch_case c;
    int unsigned slot;
    int unsigned p[];
    int unsigned v;
    slot = int'(r.ctx.job.slot);
    if (!exp_q.exists(slot)) begin
      $display("unexpected result slot %0d", slot);
      n_fail++;
      return;
    end
    c = exp_q[slot];
    exp_q.delete(slot);
    if (sent_order[0] != slot) n_ooo++;
    foreach (sent_order[i])
    if (sent_order[i] == slot) begin
      sent_order.delete(i);
      break;
    end
    if (c.nerr > c.t) return;  // t+1 errors: no requirement on the solver alone
    if (r.deg_over_t || int'(r.deg) != c.nerr) begin
      $display("case %0d t %0d nerr %0d: deg %0d over %0d", c.id, c.t, c.nerr, r.deg, r.deg_over_t);
      n_fail++;
      return;
    end
    p = new[c.nerr + 1];
    foreach (p[j]) p[j] = int'(r.loc[j]);
    for (int unsigned j = c.nerr + 1; j <= CFG.T_MAX; j++) begin
      if (r.loc[j] != '0) begin
        $display("case %0d: coefficient %0d above the degree is nonzero", c.id, j);
        n_fail++;
      end
    end
    if (p[c.nerr] == 0) begin
      $display("case %0d: top coefficient zero", c.id);
      n_fail++;
    end
    foreach (c.errpos[k]) begin
      v = gf.eval(p, longint'(c.errpos[k]));
      if (v != 0) begin
        $display("case %0d: locator nonzero at error position %0d", c.id, c.errpos[k]);
        n_fail++;
      end
    end
    // proportional to the reference (monic) locator: p[j] ref[v] == ref[j] p[v]
    if (c.loc.size() == c.nerr + 1) begin
      foreach (c.loc[j]) begin
        if (gf.mul(p[j], c.loc[c.nerr]) != gf.mul(c.loc[j], p[c.nerr])) begin
          $display("case %0d: coefficient %0d differs from the galois locator", c.id, j);
          n_fail++;
          break;
        end
      end
    end
  endfunction

  // Monitor with random back-pressure
  initial begin
    forever begin
      @(negedge clk);
      loc_ready = ($urandom_range(99) >= bp);
      if (loc_valid && loc_ready) begin
        check(loc);
        n_recv++;
      end
    end
  end

  function automatic idn_tb_bch_case rand_case(int unsigned id, int unsigned t, int unsigned k);
    idn_tb_bch_case c;
    int unsigned n;
    int unsigned pos;
    bit seen[int unsigned];
    c = new();
    c.id = id;
    c.t = t;
    c.nerr = k;
    n = nbits(t);
    while (c.errpos.size() < k) begin
      pos = $urandom_range(n - 1);
      if (!seen.exists(pos)) begin
        seen[pos] = 1'b1;
        c.errpos.push_back(pos);
      end
    end
    gf.syndromes(c.errpos, t, c.syn);
    return c;
  endfunction

  task automatic measure(int unsigned t);
    idn_tb_bch_case c;
    longint t0;
    int unsigned r0;
    c  = rand_case(9000 + t, t, t);
    r0 = n_recv;
    t0 = cyc;
    send(c, 900 + t);
    t0 = cyc;  // cycle count after the accepting edge
    while (!loc_valid) @(posedge clk);
    $display("KES cycles t=%0d: %0d (accepting edge to result valid)", t, cyc - t0);
    while (n_recv == r0) @(posedge clk);
  endtask

  initial begin
    idn_tb_bch_vec vec;
    idn_tb_bch_case all[$];
    int unsigned tmid;
    string path;
    int unsigned ts[$];
    if (!$value$plusargs("name=%s", name)) name = "kes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("nrand=%d", nrand)) nrand = 200;
    if (!$value$plusargs("bp=%d", bp)) bp = 30;
    void'($urandom(seed));
    gf  = new(M);
    cyc = 0;
    if (CFG.GF_M == 14 || CFG.GF_M == 15) ts = '{4, 17, 40, 72};
    else ts = '{4, 8};
    foreach (ts[i]) begin
      vec  = new();
      path = $sformatf("dv/tests/cases/bch_m%0d_s%0d_t%0d.txt", CFG.GF_M, CFG.SECTOR_BYTES, ts[i]);
      if (!vec.load(path)) fail({"cannot read ", path});
      foreach (vec.cases[k]) all.push_back(vec.cases[k]);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    // single sectors, no back-pressure: solver cycles
    bp   = 0;
    tmid = (CFG.T_MAX >= 40) ? 40 : CFG.T_MIN;
    measure(CFG.T_MAX);
    measure(tmid);
    if (!$value$plusargs("bp=%d", bp)) bp = 30;
    // vector cases in random order, then random t per sector, back to back
    all.shuffle();
    foreach (all[i]) send(all[i], i);
    for (int unsigned i = 0; i < nrand; i++) begin
      int unsigned t;
      int unsigned k;
      t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      k = ($urandom_range(9) == 0) ? t + 1 : $urandom_range(t, 1);
      send(rand_case(i, t, k), 100 + i);
    end
    while (n_recv < n_sent && cyc < WATCHDOG) @(posedge clk);
    if (cyc >= WATCHDOG) fail($sformatf("watchdog: %0d sent, %0d received", n_sent, n_recv));
    if (exp_q.size() != 0) fail($sformatf("%0d results missing", exp_q.size()));
    if (n_fail != 0) fail($sformatf("%0d mismatches", n_fail));
    if (CFG.NUM_SOLVERS > 1 && n_ooo == 0) fail("no out-of-order completion was exercised");
    $display("kes: %0d sectors, %0d out of order", n_recv, n_ooo);
    $display("IDN-TEST PASS %s", name);
    $finish;
  end

`ifdef TB_DEBUG
  always @(posedge clk) begin
    if (syn_valid && syn_ready)
      $display("%0t ACC slot %0d t %0d", $time, syn.ctx.job.slot, syn.ctx.job.t);
    if (loc_valid && loc_ready) $display("%0t RES slot %0d", $time, loc.ctx.job.slot);
  end
`endif

  initial begin
    #(2ns * WATCHDOG + 100ns);
    fail("watchdog");
  end
endmodule
