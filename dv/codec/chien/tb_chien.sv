// tb_chien: unit bench of the Chien search engine (idn_chien).
// Feeds the galois locators of the vector files and random locators built in the bench
// (monic products of (x + alpha^j) times a random nonzero constant, with random t per
// sector, some with a root in the front pad above n'-1), back to back with random
// back-pressure on both outputs. Checks: blocks B-1 down to 0 in order, the last flag on
// block 0, the pad byte count, the error positions (mask bit r of block b = position
// (B-1-b) P + r) equal to errpos, and the root count.
// Plusargs: +name=<test> +seed=<n> +nrand=<sectors> +bp=<percent ready low>
`include "idn_typedefs.svh"
`timescale 1ns / 100ps
module tb_chien;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)
  localparam int unsigned M = CFG.GF_M;
  localparam int unsigned P = CFG.LANE_W;
  localparam int unsigned ZB_W = (CFG.LANE_W > 8) ? $clog2(CFG.LANE_W / 8) : 1;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1ns clk = ~clk;

  loc_job_t                                  loc;
  logic                                      loc_valid = 1'b0;
  logic                                      loc_ready;
  err_blk_t                                  blk;
  logic                                      blk_last;
  logic                           [ZB_W-1:0] blk_zb;
  logic                                      blk_valid;
  logic                                      blk_ready = 1'b1;
  idn_codec_pkg::idn_chien_done_t            done;
  logic                                      done_valid;
  logic                                      done_ready = 1'b1;

  idn_chien #(
      .CFG      (CFG),
      .loc_job_t(loc_job_t),
      .err_blk_t(err_blk_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .loc_i       (loc),
      .loc_valid_i (loc_valid),
      .loc_ready_o (loc_ready),
      .blk_o       (blk),
      .blk_last_o  (blk_last),
      .blk_zb_o    (blk_zb),
      .blk_valid_o (blk_valid),
      .blk_ready_i (blk_ready),
      .done_o      (done),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready)
  );

  typedef struct {
    int unsigned slot;
    int unsigned t;
    int unsigned roots;
    bit          pos[int unsigned];
  } exp_t;

  string name;
  int unsigned seed;
  int unsigned nrand;
  int unsigned bp;
  idn_tb_gf gf;
  exp_t exp_q[$];
  int unsigned n_sent;
  int unsigned n_done;
  int unsigned n_fail;
  longint cyc;
  // block stream state of the sector at the head of exp_q
  // (the next sector's blocks may pass while the previous root count waits)
  int unsigned next_blk;
  bit in_sector;
  int unsigned blk_idx;  // sector of the block stream, index into exp_q
  bit found[int unsigned][int unsigned];  // by sector index, by position

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(string why);
    $display("IDN-TEST FAIL %s %s", name, why);
    $fatal(1);
  endtask

  function automatic int unsigned nbits(int unsigned t);
    return idn_pkg::idn_stored_bits(CFG, t);
  endfunction

  function automatic int unsigned nblocks(int unsigned t);
    return (nbits(t) + P - 1) / P;
  endfunction

  // p: coefficients x^0 .. x^v; pos: the expected roots among positions 0 .. n'-1
  task automatic send(int unsigned t, int unsigned p[], int unsigned pos[$], int unsigned slot);
    loc_job_t l;
    exp_t e;
    l              = '0;
    l.ctx.job.slot = idn_pkg::idn_slot_t'(slot);
    l.ctx.job.t    = idn_pkg::idn_t_t'(t);
    l.deg          = idn_pkg::IDN_T_W'(p.size() - 1);
    foreach (p[j]) l.loc[j] = gf_t'(p[j]);
    e.slot = slot;
    e.t = t;
    e.roots = pos.size();
    foreach (pos[k]) e.pos[pos[k]] = 1'b1;
    exp_q.push_back(e);
    @(negedge clk);
    loc       = l;
    loc_valid = 1'b1;
    while (!loc_ready) @(negedge clk);
    @(posedge clk);
    #0.1;
    loc_valid = 1'b0;
    n_sent++;
  endtask

  // Block and done monitor with random back-pressure
  initial begin
    forever begin
      @(negedge clk);
      blk_ready  = ($urandom_range(99) >= bp);
      done_ready = ($urandom_range(99) >= bp);
      // a root count and the next sector's first block may transfer in one cycle
      if (done_valid && done_ready) begin
        exp_t e;
        e = exp_q[n_done];
        if (blk_idx <= n_done) begin
          $display("slot %0d: root count before the last block", e.slot);
          n_fail++;
        end
        if (int'(done.roots) != e.roots || int'(done.ctx.job.slot) != e.slot) begin
          $display("slot %0d: roots %0d, expected %0d", e.slot, done.roots, e.roots);
          n_fail++;
        end
        if (found[n_done].size() != e.pos.size()) begin
          $display("slot %0d: %0d positions found, %0d expected", e.slot, found[n_done].size(),
                   e.pos.size());
          n_fail++;
        end
        foreach (e.pos[j]) begin
          if (!found[n_done].exists(j)) begin
            $display("slot %0d: position %0d not found", e.slot, j);
            n_fail++;
          end
        end
        n_done++;
      end
      if (blk_valid && blk_ready) begin
        exp_t e;
        int unsigned b;
        if (exp_q.size() <= blk_idx) fail("block without a sector");
        e = exp_q[blk_idx];
        if (!in_sector) begin
          next_blk = nblocks(e.t) - 1;
          in_sector = 1'b1;
          found[blk_idx][0] = 1'b0;
          found[blk_idx].delete();
        end
        b = int'(blk.blk);
        if (b != next_blk || int'(blk.slot) != e.slot) begin
          $display("slot %0d: block %0d (slot %0d), expected block %0d", e.slot, b, blk.slot,
                   next_blk);
          n_fail++;
        end
        if (blk_last != (b == 0)) begin
          $display("slot %0d: last flag on block %0d", e.slot, b);
          n_fail++;
        end
        if (int'(blk_zb) != (nblocks(e.t) * P - nbits(e.t)) / 8) begin
          $display("slot %0d: pad bytes %0d", e.slot, blk_zb);
          n_fail++;
        end
        for (int unsigned r = 0; r < P; r++) begin
          if (blk.mask[r]) found[blk_idx][(nblocks(e.t)-1-b)*P+r] = 1'b1;
        end
        next_blk = b - 1;
        if (blk_last) begin
          in_sector = 1'b0;
          blk_idx++;
        end
`ifdef TB_DEBUG
        $display("%0t blk slot %0d b %0d last %0d", $time, blk.slot, b, blk_last);
`endif
      end
    end
  end

  task automatic send_random(int unsigned i);
    int unsigned t;
    int unsigned k;
    int unsigned n;
    int unsigned x;
    int unsigned pos[$];
    int unsigned roots[$];
    int unsigned p[];
    int unsigned c;
    bit seen[int unsigned];
    t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
    k = $urandom_range(t, 1);
    n = nbits(t);
    while (pos.size() < k) begin
      // one sector in four puts its first root in the front pad, above n'-1
      if (pos.size() == 0 && $urandom_range(3) == 0 && nblocks(t) * P > n) begin
        x = $urandom_range(nblocks(t) * P - 1, n);
      end else begin
        x = $urandom_range(n - 1);
      end
      if (!seen.exists(x)) begin
        seen[x] = 1'b1;
        pos.push_back(x);
        if (x < n) roots.push_back(x);
      end
    end
    gf.locator(pos, p);
    c = $urandom_range(gf.n, 1);
    foreach (p[j]) p[j] = gf.mul(p[j], c);
    send(t, p, roots, 100 + i);
  endtask

  initial begin
    idn_tb_bch_vec vec;
    string path;
    int unsigned ts[$];
    int unsigned slot;
    if (!$value$plusargs("name=%s", name)) name = "chien";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("nrand=%d", nrand)) nrand = 60;
    if (!$value$plusargs("bp=%d", bp)) bp = 20;
    void'($urandom(seed));
    gf  = new(M);
    cyc = 0;
    if (CFG.GF_M == 14 || CFG.GF_M == 15) ts = '{4, 17, 40, 72};
    else ts = '{4, 8};
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    slot = 0;
    foreach (ts[i]) begin
      vec  = new();
      path = $sformatf("dv/tests/cases/bch_m%0d_s%0d_t%0d.txt", CFG.GF_M, CFG.SECTOR_BYTES, ts[i]);
      if (!vec.load(path)) fail({"cannot read ", path});
      foreach (vec.cases[k]) begin
        if (vec.cases[k].nerr >= 1 && vec.cases[k].nerr <= vec.cases[k].t) begin
          send(vec.cases[k].t, vec.cases[k].loc, vec.cases[k].errpos, slot);
          slot++;
        end
      end
    end
    for (int unsigned i = 0; i < nrand; i++) send_random(i);
    while (n_done < n_sent && cyc < WATCHDOG) @(posedge clk);
    if (cyc >= WATCHDOG) fail($sformatf("watchdog: %0d sent, %0d done", n_sent, n_done));
    if (n_fail != 0) fail($sformatf("%0d mismatches", n_fail));
    $display("chien: %0d sectors searched in %0d cycles", n_done, cyc);
    $display("IDN-TEST PASS %s", name);
    $finish;
  end

  initial begin
    #(2ns * WATCHDOG + 100ns);
    fail("watchdog");
  end
endmodule
