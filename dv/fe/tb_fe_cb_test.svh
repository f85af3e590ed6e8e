// tb_fe_cb_test: the copyback test of the front-end bench (+test=cb).
// Function: copyback chapter, Front end; interface chapter, Descriptor (opcode 12).
//   (a) every invalid rule of opcode 12, each several times on random rings among valid
//   copybacks (and, in boot, a tag out of range): INVALID with all other fields zero, never
//   sent to a die; (b) the two credits: a copyback is sent only when both dies (two credits
//   of one die) have room, a copyback that waits holds no credit: with the credit hold taken
//   by a first copyback, the dies of a second waiting copyback stay fully usable by other
//   rings, and another ring gets all but the holder's credit of a held die; (c) the bound of
//   the credit hold (front-end chapter, Die credits and the copyback credit hold, Bound): a
//   copyback of ring 0 (weight 1) whose two die queues are full while three rings of weight
//   8 keep posting to its destination die (served once every few cycles) is on cmd_o at most
//   D = 1 + (2 + sum of the other rings' weights) * (BPD + 5) + XCTX cycles after the cycle
//   in which its last needed credit is back in the front end; (d) the program bucket is charged
//   NODATA_CHARGE per copyback and the read bucket nothing; (e) reset with the hold
//   recorded: after it another ring takes every credit of a die; (f) random copybacks,
//   valid and invalid, among random traffic on four rings. Every command is compared with the
//   reference decode (kind COPYBACK, source fields, dst_die, dst_block, dst_page, dst_t), no
//   command may follow a copyback in the next cycle, and the completion events count
//   copybacks in class program (final checks of the bench).
// Latency, handshakes: included in tb_idn_fe; uses its models and tasks.
localparam int unsigned CB_BPD = 512 / CFG.AXI_DW;  // buffer words per descriptor
localparam int unsigned CB_DPC = CB_BPD + 5;  // cycles from one selection to the next
int unsigned cb_rule_n                                  [CB_RULES];
bit          cb_bg_on;  // background posting to one die
int          cb_bg_die;
int          cb_bg_src;
int unsigned cb_max_lat;

// The command of tag was sent to the scheduler since the tag was last posted (the
// firmware model drops its record at the completion).
function automatic bit sent(int unsigned tag);
  return sch.disp_cyc.exists(tag);
endfunction

// Post one descriptor on ring r once it has room and a tag: a valid copyback src -> dst
// (rule < 0) or the invalid rule; returns the tag.
task automatic cb_post(int unsigned r, int rule, int src, int dst, output int unsigned tag);
  idn_desc_t   d;
  int unsigned n;
  n = 0;
  while (fw.sq_space(
      r
  ) == 0 || !fw.tag_avail()) begin
    wait_cycles(1);
    n++;
    if (n > 50000) tb_fail($sformatf("no room or tag to post on ring %0d", r));
  end
  tag = fw.take_tag();
  if (rule < 0) d = fw.gen_cb(tag, src, dst);
  else begin
    d = fw.gen_cb_invalid(tag, rule);
    cb_rule_n[rule]++;
  end
  sch.disp_cyc.delete(tag);
  fw.post(r, d);
  fw.ring_tags[r]++;
endtask

// A plain valid command (never a copyback) to die on ring r; opc 0: any opcode.
task automatic cb_post_plain(int unsigned r, int die, int unsigned opc, output int unsigned tag);
  idn_desc_t   d;
  int unsigned n;
  int unsigned save;
  n = 0;
  while (fw.sq_space(
      r
  ) == 0 || !fw.tag_avail()) begin
    wait_cycles(1);
    n++;
    if (n > 50000) tb_fail($sformatf("no room or tag to post on ring %0d", r));
  end
  save      = fw.cb_pct;
  fw.cb_pct = 0;
  tag       = fw.take_tag();
  do d = fw.gen_valid(tag, die); while (opc != 0 && d.hdr.opcode != 4'(opc));
  fw.cb_pct = save;
  sch.disp_cyc.delete(tag);
  fw.post(r, d);
  fw.ring_tags[r]++;
endtask

// Wait until die d holds n entries in the scheduler stub.
task automatic cb_wait_fill(int unsigned d, int unsigned n, string what);
  int unsigned k;
  k = 0;
  while (sch.dq[d].size() < n) begin
    wait_cycles(1);
    k++;
    if (k > 20000)
      tb_fail($sformatf("%s: die %0d holds %0d entries, not %0d", what, d, sch.dq[d].size(), n));
  end
endtask

task automatic cb_wait_disp(int unsigned tag, int unsigned limit, string what);
  int unsigned k;
  k = 0;
  while (!sent(
      tag
  )) begin
    wait_cycles(1);
    k++;
    if (k > limit)
      tb_fail($sformatf("%s: copyback %0d not sent after %0d cycles", what, tag, limit));
  end
endtask

// Fill die d with DIE_Q_DEPTH / 2 copybacks from d to d on ring r (two credits each).
task automatic cb_fill(int unsigned r, int unsigned d);
  int unsigned tag;
  for (int i = 0; i < CFG.DIE_Q_DEPTH / 2; i++) cb_post(r, -1, d, d, tag);
  cb_wait_fill(d, CFG.DIE_Q_DEPTH, "fill");
endtask

// (a) Every invalid rule of opcode 12.
task automatic cb_invalid_rules();
  int unsigned tag;
  for (int rep = 0; rep < 3; rep++) begin
    for (int k = 0; k < CB_RULES; k++) begin
      cb_post($urandom_range(NSQ - 1), k, -1, -1, tag);
      if ($urandom_range(1) == 0) cb_post($urandom_range(NSQ - 1), -1, -1, -1, tag);
      wait_cycles($urandom_range(4));
    end
  end
  // A tag out of range (boot: tags 16..255), otherwise valid.
  if (CFG.NUM_TAGS < 256) begin
    for (int i = 0; i < 3; i++) begin
      int unsigned r;
      r = $urandom_range(NSQ - 1);
      while (fw.sq_space(r) == 0) wait_cycles(1);
      fw.post(r, fw.gen_cb(fw.free_bad_tags.pop_front()));
      fw.ring_tags[r]++;
    end
  end
  wait_quiet();
  foreach (cb_rule_n[k])
    if (cb_rule_n[k] < 3) tb_fail($sformatf("rule %0d posted %0d times", k, cb_rule_n[k]));
  $display("fe cb: invalid rules posted %0d times each; %0d copybacks sent", 3, sch.n_cb);
endtask

// (b) Credits on two die queues and the credit hold, directed.
task automatic cb_credits();
  int unsigned t1;
  int unsigned t2;
  int unsigned tag;
  int unsigned ty  [$];
  int unsigned x;
  int unsigned y;
  int unsigned z;
  int unsigned w;
  x = 0;
  y = 1;
  z = 2;
  w = 3;
  // Part 1: copyback 1 from x (full) to y (empty) takes the hold; ring 2 posts DIE_Q_DEPTH
  // commands to y: all but one are sent (the holder keeps its credit of y).
  sch.held[x] = 1;
  sch.held[y] = 1;
  cb_fill(0, x);
  cb_post(1, -1, x, y, t1);
  wait_cycles(300);
  if (sent(t1)) tb_fail("copyback sent to a full source die");
  for (int i = 0; i < CFG.DIE_Q_DEPTH; i++) begin
    cb_post_plain(2, y, 0, tag);
    ty.push_back(tag);
  end
  wait_cycles(1000);
  if (sch.dq[y].size() != CFG.DIE_Q_DEPTH - 1) begin
    tb_fail($sformatf(
            "held die %0d: %0d of %0d credits taken by another ring, expected %0d %s",
            y,
            sch.dq[y].size(),
            CFG.DIE_Q_DEPTH,
            CFG.DIE_Q_DEPTH - 1,
            "(the credit hold keeps one for the copyback)"
            ));
  end
  if (sent(t1)) tb_fail("copyback sent while its source die is full");
  sch.held[x] = 0;
  cb_wait_disp(t1, 2000, "hold, part 1");
  wait_cycles(200);
  if (sent(ty[CFG.DIE_Q_DEPTH-1])) tb_fail("a command beyond the credits of die 1");
  sch.held[y] = 0;
  wait_quiet();
  // Part 2: copyback 1 (x full -> y) holds; copyback 2 (z full -> w) waits like a plain
  // descriptor and holds nothing of w: copybacks from w to w on ring 2 take all of w.
  sch.held[x] = 1;
  sch.held[z] = 1;
  sch.held[w] = 1;
  cb_fill(0, x);
  cb_fill(3, z);
  cb_post(1, -1, x, y, t1);
  wait_cycles(300);
  cb_post(3, -1, z, w, t2);
  wait_cycles(300);
  for (int i = 0; i < CFG.DIE_Q_DEPTH / 2; i++) cb_post(2, -1, w, w, tag);
  cb_wait_fill(w, CFG.DIE_Q_DEPTH, "a waiting copyback that does not hold the register");
  if (sent(t1) || sent(t2)) tb_fail("copyback sent to a full die");
  sch.held[x] = 0;
  cb_wait_disp(t1, 2000, "hold, part 2");
  sch.held[z] = 0;
  wait_cycles(500);
  if (sent(t2)) tb_fail("copyback sent to a full destination die");
  sch.held[w] = 0;
  cb_wait_disp(t2, 2000, "second copyback");
  wait_quiet();
  $display("fe cb: credit hold: %0d of %0d credits of a held die to another ring",
           CFG.DIE_Q_DEPTH - 1, CFG.DIE_Q_DEPTH);
endtask

// Background posting of plain commands on rings 1..3: three in five to one die (the
// copyback's destination), the others to dies the copyback does not use, so the rings keep
// their turns of the weighted round robin.
always @(posedge clk) begin
  if (cb_bg_on) begin
    for (int r = 1; r < NSQ; r++) begin
      automatic int unsigned save = fw.cb_pct;
      automatic int          die = cb_bg_die;
      if ($urandom_range(4) >= 3) begin
        do die = $urandom_range(NDIES - 1); while (die == cb_bg_die || die == cb_bg_src);
      end
      fw.cb_pct = 0;
      void'(fw.post_random(r, die));
      fw.cb_pct = save;
    end
  end
end

// (c) The dispatch bound given by the credit hold.
// The destination die is released first; the source die a_late cycles later, so that the
// other rings take turns on the destination's spare credits while the copyback waits.
task automatic cb_bound(int unsigned a, int unsigned b, int unsigned gap, int unsigned a_late);
  int unsigned     tag;
  longint unsigned t_rel;
  longint unsigned t_av;
  longint unsigned lat;
  longint unsigned bound;
  int unsigned     wsum;
  sch.held[a] = 1;
  sch.held[b] = 1;
  cb_fill(1, a);
  if (b != a) cb_fill(2, b);
  cb_post(0, -1, a, b, tag);
  cb_bg_die = b;
  cb_bg_src = a;
  cb_bg_on  = 1;
  wait_cycles(400);
  if (sent(tag)) tb_fail("copyback sent to full dies");
  sch.die_gap[b] = gap;
  t_rel          = sch.now;
  sch.held[b]    = 0;
  if (a != b) wait_cycles(a_late);
  sch.held[a] = 0;
  cb_wait_disp(tag, 40000, "bound");
  // The first cycle with both credits in the front end: the cycle after the stub's first
  // credit pulse of each die after the release (two of one die when a == b).
  t_av = 0;
  foreach (sch.cred_cyc[a][i]) begin
    if (sch.cred_cyc[a][i] >= t_rel) begin
      t_av = sch.cred_cyc[a][i] + 1;
      break;
    end
  end
  if (b != a) begin
    foreach (sch.cred_cyc[b][i]) begin
      if (sch.cred_cyc[b][i] >= t_rel) begin
        if (sch.cred_cyc[b][i] + 1 > t_av) t_av = sch.cred_cyc[b][i] + 1;
        break;
      end
    end
  end else begin
    int n;
    n = 0;
    foreach (sch.cred_cyc[a][i]) begin
      if (sch.cred_cyc[a][i] >= t_rel) begin
        n++;
        if (n == 2) begin
          t_av = sch.cred_cyc[a][i] + 1;
          break;
        end
      end
    end
  end
  wsum = 0;
  for (int r = 1; r < NSQ; r++) wsum += (fw.weight[r] > 0) ? fw.weight[r] : 1;
  bound = 1 + (2 + wsum) * CB_DPC + XCTX;
  // The stub sees cmd_o at the edge after the cycle that carries it.
  if (t_av == 0 || sch.disp_cyc[tag] <= t_av) begin
    tb_fail("copyback sent before the front end had its credits");
  end
  lat = sch.disp_cyc[tag] - 1 - t_av;
  $display("fe cb: copyback %0d -> %0d on cmd_o %0d cycles after its credits were back (D %0d)", a,
           b, lat, bound);
  if (lat > bound) begin
    tb_fail($sformatf("copyback sent %0d cycles after its credits, bound %0d", lat, bound));
  end
  if (lat > cb_max_lat) cb_max_lat = lat;
  cb_bg_on = 0;
  wait_quiet();
  sch.die_gap[b] = 0;
endtask

// (d) NODATA_CHARGE on the program bucket, nothing on the read bucket.
task automatic cb_charge();
  int unsigned nodata;
  int unsigned burst;
  int unsigned tag;
  int unsigned n0;
  int unsigned n1;
  int unsigned tr[2];
  idn_desc_t d;
  nodata = 1000 + $urandom_range(200);  // not a multiple of the sector size
  burst  = 3 * nodata + nodata / 2;
  for (int r = 0; r < NSQ; r++) vif.ring_regs[r].nodata_charge <= IDN_BKT_CHG_W'(nodata);
  // Ring 0: program bucket burst 3.5 charges, rate zero; read bucket empty, rate zero.
  vif.ring_regs[0].wr_rate  <= '0;
  vif.ring_regs[0].wr_burst <= IDN_BKT_BURST_W'(burst);
  vif.ring_regs[0].rd_rate  <= '0;
  vif.ring_regs[0].rd_burst <= '0;
  // Ring 1: read bucket empty, rate zero; program bucket off.
  vif.ring_regs[1].rd_rate  <= '0;
  vif.ring_regs[1].rd_burst <= '0;
  wait_cycles(5);
  vif.ring_regs[0].wr_bkt_en <= 1'b1;
  vif.ring_regs[0].rd_bkt_en <= 1'b1;
  vif.ring_regs[1].rd_bkt_en <= 1'b1;
  wait_cycles(10);
  n0 = sch.n_cmd_ring[0];
  n1 = sch.n_cmd_ring[1];
  // Full two-plane masks: a charge of sectors times the sector size would exceed the burst.
  for (int i = 0; i < 6; i++) begin
    while (fw.sq_space(0) == 0 || !fw.tag_avail()) wait_cycles(1);
    tag = fw.take_tag();
    d = fw.gen_cb(tag);
    d.hdr.plane_mask = 8'h3;
    d.hdr.sect_mask = ((32'h1 << SPP) - 1) | (((32'h1 << SPP) - 1) << 16);
    sch.disp_cyc.delete(tag);
    fw.post(0, d);
    fw.ring_tags[0]++;
  end
  for (int i = 0; i < 3; i++) cb_post(1, -1, -1, -1, tag);
  for (int i = 0; i < 2; i++) cb_post_plain(1, -1, 1, tr[i]);
  wait_cycles(3000);
  // Level burst, then burst - k * nodata: sent while at least zero, so floor(burst/nodata) + 1.
  if (sch.n_cmd_ring[0] - n0 != burst / nodata + 1) begin
    tb_fail($sformatf(
            "program bucket: %0d copybacks sent, expected %0d (burst %0d, NODATA_CHARGE %0d)",
            sch.n_cmd_ring[0] - n0,
            burst / nodata + 1,
            burst,
            nodata
            ));
  end
  // Read bucket at zero: the copybacks pass and leave it at zero, the first read takes it
  // below zero, the second read waits.
  if (sch.n_cmd_ring[1] - n1 != 4 || !sent(tr[0]) || sent(tr[1])) begin
    tb_fail($sformatf(
            "read bucket at zero: %0d commands of ring 1 sent, expected the 3 copybacks and %s",
            sch.n_cmd_ring[1] - n1,
            "one read (a copyback charges no read bucket)"
            ));
  end
  $display("fe cb: program bucket (burst %0d, NODATA_CHARGE %0d): %0d copybacks sent", burst,
           nodata, sch.n_cmd_ring[0] - n0);
  vif.ring_regs[0].wr_bkt_en <= 1'b0;
  vif.ring_regs[0].rd_bkt_en <= 1'b0;
  vif.ring_regs[1].rd_bkt_en <= 1'b0;
  wait_quiet();
endtask

// (e) Reset with copybacks in flight and the credit hold recorded: after it the hold is empty
// (front-end chapter: the hold clears at reset), so another ring takes all the credits of
// the former holder's destination die.
task automatic cb_reset();
  int unsigned t1;
  int unsigned tag;
  sch.held[0] = 1;
  cb_fill(0, 0);
  cb_post(1, -1, 0, 1, t1);
  fw.cb_pct = 50;
  for (int i = 0; i < 6; i++) void'(fw.post_random(2 + (i % 2)));
  wait_cycles(300);
  if (sent(t1)) tb_fail("copyback sent to a full source die");
  vif.rst_n <= 1'b0;
  wait_cycles(4);
  fw.restart_all();
  ev_cnt.delete();
  foreach (sch.held[d]) sch.held[d] = 0;
  fw.cb_pct = 0;
  wait_cycles(2);
  vif.rst_n <= 1'b1;
  wait_cycles(3);
  sch.held[1] = 1;
  cb_post(0, -1, 0, 2, tag);  // a copyback that does not wait
  for (int i = 0; i < CFG.DIE_Q_DEPTH; i++) cb_post_plain(2, 1, 0, tag);
  cb_wait_fill(1, CFG.DIE_Q_DEPTH, "after the reset (no hold)");
  sch.held[1] = 0;
  wait_quiet();
  $display("fe cb: reset with the hold recorded: all %0d credits of its die free after it",
           CFG.DIE_Q_DEPTH);
endtask

task automatic test_cb();
  vif.fetch_en <= 1'b1;
  fw.cb_pct = 0;
  cb_invalid_rules();
  cb_credits();
  // (c) source and destination: another channel, the same channel, the same die.
  cb_bound(0, NDIES - 1, 3 * CB_DPC, 0);
  cb_bound(1, 0, 2 * CB_DPC, 0);
  cb_bound(2, 2, 3 * CB_DPC, 0);
  cb_bound(0, 1, CB_DPC, 300);
  cb_bound(NDIES - 1, 1, 2 * CB_DPC, 150 + $urandom_range(200));
  cb_bound(2, 3, CB_DPC, 77);
  cb_charge();
  cb_reset();
  // (f) Random copybacks among random traffic.
  fw.cq_lag      = 3;
  fw.cb_pct      = 40;
  fw.invalid_pct = 25;
  post_n(500, 4'hF);
  wait_quiet();
  $display("fe cb: %0d copybacks sent in all; longest wait after the credits %0d cycles", sch.n_cb,
           cb_max_lat);
  if (sch.n_cb < 100) tb_fail("too few copybacks sent");
endtask
