// tb_fe_cbfair_test: fairness of the copyback credit hold, directed (+test=cbfair).
// Function: front-end chapter, Die credits and the copyback credit hold (Fairness and the
//   bound after a release). One ring posts copybacks from die a to die b back to back, the
//   other rings post reads to a and b; the stub serves each of the two dies once every gap
//   cycles, so that credits are scarce and every ring stays backlogged. Over a window the
//   test counts each ring's dispatches and checks: every ring's share of them within 25 % of
//   its weight share (the specification's tolerance with every ring backlogged on the held
//   dies and equal weights), and every copyback on cmd_o within the bound B of the
//   specification after the previous one (its ring is backlogged, so its next copyback is at
//   its head from then on). Cases: weights 1, 1, 1, 1 with dies on two channels, on one
//   channel and one die; then the copyback ring on ring 2 with rings of weights 1, 1, 1, 1 on
//   a pair of dies, short gap. The helper fr_run serves the random test too.
// Latency, handshakes: included in tb_idn_fe; uses its models and tasks.
bit fr_on;  // posting of the fairness run
int unsigned fr_h;  // the copyback ring
int unsigned fr_a;  // source die
int unsigned fr_b;  // destination die
int unsigned fr_bg;  // per cent of the readers' commands to other dies
int unsigned fr_rd;  // rings that post reads
longint unsigned fr_last;  // cycle of the last copyback on cmd_o
longint unsigned fr_max;  // longest copyback wait in the window
int unsigned fr_ncb;  // copybacks of ring fr_h in the window
int unsigned fr_nheld[NSQ];  // commands to the held dies in the window, per ring
int unsigned fr_n_prev;
bit fr_count;
bit fr_check = 1;  // fr_shares fails outside the tolerance

// One command of ring r on cmd_o this cycle: count it (the stub has taken it).
always @(posedge clk) begin
  if (fr_on && vif.rst_n && vif.cmd_valid && fw.rec.exists(vif.cmd.tag)) begin
    automatic int unsigned r = fw.rec[vif.cmd.tag].ring;
    automatic
    bit
    held = (32'(vif.cmd.die) == fr_a) || (32'(vif.cmd.die) == fr_b) ||
        ((vif.cmd.kind == IDN_NOP_COPYBACK) &&
         ((32'(vif.cmd.dst_die) == fr_a) || (32'(vif.cmd.dst_die) == fr_b)));
    if (fr_count && held) fr_nheld[r]++;
    if (vif.cmd.kind == IDN_NOP_COPYBACK && r == fr_h) begin
      if (fr_count) begin
        fr_ncb++;
        if (sch.now - fr_last > fr_max) fr_max = sch.now - fr_last;
      end
      fr_last = sch.now;
    end
  end
end

// Posting: the copyback ring keeps its ring full of copybacks a -> b, the readers of reads
// to a or b (fr_bg per cent to another die).
always @(posedge clk) begin
  if (fr_on && vif.rst_n) begin
    for (int r = 0; r < NSQ; r++) begin
      automatic idn_desc_t   d;
      automatic int unsigned tag;
      automatic int          die;
      if (fw.sq_space(r) == 0 || !fw.tag_avail() || fw.ring_tags[r] >= fw.ring_quota) continue;
      if (r == fr_h) begin
        tag = fw.take_tag();
        d   = fw.gen_cb(tag, fr_a, fr_b);
      end else if (fr_rd[r]) begin
        die = ($urandom_range(1) == 0) ? fr_a : fr_b;
        if ($urandom_range(99) < fr_bg) begin
          do die = $urandom_range(NDIES - 1); while (die == fr_a || die == fr_b);
        end
        tag = fw.take_tag();
        do d = fw.gen_valid(tag, die); while (d.hdr.opcode != 4'd1);
      end else begin
        continue;
      end
      sch.disp_cyc.delete(tag);
      fw.post(r, d);
      fw.ring_tags[r]++;
    end
  end
end

// The bound B of the specification for a copyback of ring h after its ring's previous one:
// (NSQ - 1 + ceil(T / Q)) * (L + DMAX) + DMAX + L + 1 + D, with L the stub's liveness bound
// (an entry leaves its die queue within Q * (gap + dly_max) + 1 cycles of its insert).
function automatic longint unsigned fr_bound(int unsigned h, int unsigned gap);
  longint unsigned l;
  longint unsigned d;
  longint unsigned dmax;
  int unsigned     t;
  int unsigned     wall;
  t    = 0;
  wall = 0;
  for (int r = 0; r < NSQ; r++) begin
    automatic int unsigned w = (fw.weight[r] > 0) ? fw.weight[r] : 1;
    wall += w;
    if (r != h) t += w;
  end
  l    = CFG.DIE_Q_DEPTH * (gap + sch.dly_max) + 1;
  d    = 1 + (2 + t) * CB_DPC + XCTX;
  dmax = 1 + (2 + wall) * CB_DPC + XCTX;
  return (NSQ - 1 + (t + CFG.DIE_Q_DEPTH - 1) / CFG.DIE_Q_DEPTH) * (l + dmax) + dmax + l + 1 + d;
endfunction

// One fairness run: warm-up, a window of win cycles, then drain. Returns the longest wait
// and the window counts in fr_*; checks the bound.
task automatic fr_run(int unsigned h, int unsigned a, int unsigned b, int unsigned rd,
                      int unsigned gap, int unsigned bg, int unsigned win, string what);
  longint unsigned bound;
  fr_h  = h;
  fr_a  = a;
  fr_b  = b;
  fr_rd = rd;
  fr_bg = bg;
  foreach (fr_nheld[r]) fr_nheld[r] = 0;
  fr_ncb = 0;
  fr_max = 0;
  fr_count = 0;
  sch.die_gap[a] = gap;
  sch.die_gap[b] = gap;
  fw.ring_quota = CFG.NUM_TAGS / NSQ;
  fr_last = sch.now;
  fr_on = 1;
  wait_cycles(3000);
  fr_count = 1;
  wait_cycles(win);
  fr_count = 0;
  fr_on = 0;
  wait_quiet();
  sch.die_gap[a] = 0;
  sch.die_gap[b] = 0;
  fw.ring_quota = 256;
  bound = fr_bound(h, gap);
  $display(
      "fe cbfair %s: ring %0d copybacks %0d -> %0d, gap %0d: %s %0d %0d %0d %0d, %s %0d (B %0d)",
      what, h, a, b, gap, "dispatches to the dies", fr_nheld[0], fr_nheld[1], fr_nheld[2],
      fr_nheld[3], "longest copyback wait", fr_max, bound);
  if (fr_ncb == 0) tb_fail($sformatf("%s: no copyback in the window", what));
  if (fr_max > bound) tb_fail($sformatf("%s: copyback wait %0d above B %0d", what, fr_max, bound));
endtask

// Shares of the held dies' dispatches against the weight shares of the rings in mask.
function automatic void fr_shares(int unsigned mask, string what);
  int unsigned tot;
  int unsigned wsum;
  tot  = 0;
  wsum = 0;
  for (int r = 0; r < NSQ; r++) begin
    if (!mask[r]) continue;
    tot += fr_nheld[r];
    wsum += (fw.weight[r] > 0) ? fw.weight[r] : 1;
  end
  for (int r = 0; r < NSQ; r++) begin
    real share;
    real want;
    if (!mask[r]) continue;
    share = real'(fr_nheld[r]) / real'(tot);
    want  = real'((fw.weight[r] > 0) ? fw.weight[r] : 1) / real'(wsum);
    $display("fe cbfair %s: ring %0d share %0.3f, weight share %0.3f", what, r, share, want);
    if (fr_check && (share < 0.75 * want || share > 1.25 * want)) begin
      tb_fail($sformatf(
              "%s: ring %0d share %0.3f, weight share %0.3f (25 %% allowed)", what, r, share, want
              ));
    end
  end
endfunction

task automatic test_cbfair();
  int unsigned g;
  vif.fetch_en <= 1'b1;
  fw.cb_pct = 0;
  fw.invalid_pct = 0;
  g = 4 * CB_DPC;  // one service of a die per four dispatch times: credits are scarce
  fr_run(0, 0, NDIES - 1, 4'b1110, g, 0, 40000, "two channels");
  fr_shares(4'hF, "two channels");
  fr_run(0, 0, 1, 4'b1110, g, 0, 40000, "one channel");
  fr_shares(4'hF, "one channel");
  fr_run(0, 2, 2, 4'b1110, g, 0, 40000, "one die");
  fr_shares(4'hF, "one die");
  fr_run(2, 1, 0, 4'b1011, 2 * CB_DPC, 0, 40000, "ring 2");
  fr_shares(4'hF, "ring 2");
endtask
