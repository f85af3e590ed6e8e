// tb_fe_reg_test: the bandwidth regulator test of the front-end bench (+test=reg).
// Function: four backlogged rings of equal weight; ring 1 limited on its read bucket,
//   ring 2 on its program bucket (erases charged NODATA_CHARGE), rings 0 and 3 unlimited.
//   The charge of every dispatched command is computed from its descriptor by the rules of
//   the specification (read, raw read and commands without data other than erase: read
//   bucket; program, raw program and erase: program bucket; data commands sectors x sector
//   size, others NODATA_CHARGE). Checks, over windows of the run: a limited bucket's bytes
//   are at most rate x window + burst + one command and at least rate x window - burst -
//   one command (a backlogged limited ring is not held below its rate); each ring's
//   commands leave in ring order; the unlimited rings take at least four times the
//   commands of ring 1 (round robin passes over a waiting ring); ring 1 never holds more
//   than PREFETCH fetched descriptors and fills them (fetching stops); ring 1's bucket
//   disabled mid-run: its rate at least doubles; enabled again at twice the rate: the
//   bound holds with the new rate.
// Latency, handshakes: included in tb_idn_fe; uses its models and tasks.
// Dispatch log: cycle, ring, bucket (1 program), bytes charged.
longint unsigned reg_t        [  $];
int unsigned     reg_ring     [  $];
bit              reg_wr       [  $];
int unsigned     reg_bytes_q  [  $];
int unsigned     reg_ring_n   [NSQ];
int unsigned     reg_max_held;
bit              reg_mon_on;
bit              reg_post_on;
int unsigned     reg_nodata;
int unsigned     reg_q1;
int unsigned     reg_qo;
int unsigned     reg_prev_idx [NSQ];
bit              reg_seen     [NSQ];

function automatic void reg_charge(idn_desc_t d, int unsigned nodata, output bit wr,
                                   output int unsigned bytes);
  int unsigned opc;
  opc   = d.hdr.opcode;
  wr    = (opc == 2) || (opc == 10) || (opc == 3);
  bytes = is_data_op(opc) ? $countones(d.hdr.sect_mask) * CFG.SECTOR_BYTES : nodata;
endfunction

// Bytes of ring r's bucket wr dispatched in [t0, t1).
function automatic longint reg_bytes(int unsigned r, bit wr, longint unsigned t0,
                                     longint unsigned t1);
  longint n;
  n = 0;
  foreach (reg_t[i]) begin
    if (reg_ring[i] == r && reg_wr[i] == wr && reg_t[i] >= t0 && reg_t[i] < t1) begin
      n += reg_bytes_q[i];
    end
  end
  return n;
endfunction

function automatic int unsigned reg_cmds(int unsigned r, longint unsigned t0, longint unsigned t1);
  int unsigned n;
  n = 0;
  foreach (reg_t[i]) if (reg_ring[i] == r && reg_t[i] >= t0 && reg_t[i] < t1) n++;
  return n;
endfunction

// Rate in bytes per cycle (real) of a register value with IDN_BKT_FRAC_W fraction bits.
function automatic real reg_rate(longint unsigned v);
  return real'(v) / real'(longint'(1) << IDN_BKT_FRAC_W);
endfunction

task automatic reg_check_bound(string what, int unsigned r, bit wr, longint unsigned t0,
                               longint unsigned t1, longint unsigned rate, int unsigned burst,
                               int unsigned max_chg);
  longint n;
  real    hi;
  real    lo;
  n  = reg_bytes(r, wr, t0, t1);
  hi = reg_rate(rate) * real'(t1 - t0) + real'(burst) + real'(max_chg);
  lo = reg_rate(rate) * real'(t1 - t0) - real'(burst) - real'(max_chg);
  $display(
      "fe reg: %s ring %0d %s bucket: %0d bytes in %0d cycles (rate x window %0.0f, burst %0d)",
      what, r, wr ? "program" : "read", n, t1 - t0, reg_rate(rate) * real'(t1 - t0), burst);
  if (real'(n) > hi)
    tb_fail($sformatf("%s: ring %0d moved %0d bytes, bound %0.0f", what, r, n, hi));
  if (real'(n) < lo)
    tb_fail($sformatf("%s: ring %0d moved %0d bytes, under %0.0f", what, r, n, lo));
endtask

task automatic test_reg();
  int unsigned     q1;
  int unsigned     qo;
  int unsigned     nodata;
  int unsigned     max_chg;
  longint unsigned r1_rate;
  longint unsigned r2_rate;
  int unsigned     r1_burst;
  int unsigned     r2_burst;
  int unsigned     win;
  longint unsigned t0;
  longint unsigned t1;
  longint unsigned t2;
  longint unsigned t3;
  real             lim_rate;
  real             free_rate;

  q1      = (CFG.NUM_TAGS > 64) ? 40 : 7;
  qo      = (CFG.NUM_TAGS > 64) ? 64 : 3;
  nodata  = (CFG.NUM_TAGS > 64) ? 4096 : 1024;
  max_chg = IDN_SMASK_W * CFG.SECTOR_BYTES;
  if (nodata > max_chg) max_chg = nodata;
  // Ring 1: 32 (datacenter) or 2 (boot) bytes per cycle of reads; ring 2: 16 or 1 bytes
  // per cycle of programs and erases (a quarter byte per cycle fraction added to both).
  r1_rate  = ((CFG.NUM_TAGS > 64) ? 32 : 2) * (longint'(1) << IDN_BKT_FRAC_W) + 16'h4000;
  r2_rate  = ((CFG.NUM_TAGS > 64) ? 16 : 1) * (longint'(1) << IDN_BKT_FRAC_W) + 16'h4000;
  r1_burst = 16 * CFG.SECTOR_BYTES;
  r2_burst = 8 * CFG.SECTOR_BYTES;
  win      = 20000;

  for (int r = 0; r < NSQ; r++) begin
    vif.ring_regs[r].nodata_charge <= IDN_BKT_CHG_W'(nodata);
  end
  vif.ring_regs[1].rd_rate   <= IDN_BKT_RATE_W'(r1_rate);
  vif.ring_regs[1].rd_burst  <= IDN_BKT_BURST_W'(r1_burst);
  vif.ring_regs[1].rd_bkt_en <= 1'b1;
  vif.ring_regs[2].wr_rate   <= IDN_BKT_RATE_W'(r2_rate);
  vif.ring_regs[2].wr_burst  <= IDN_BKT_BURST_W'(r2_burst);
  vif.ring_regs[2].wr_bkt_en <= 1'b1;
  wait_cycles(5);

  // Backlog on every ring for the whole run; the monitor below checks every dispatch.
  vif.fetch_en <= 1'b1;
  reg_nodata  = nodata;
  reg_q1      = q1;
  reg_qo      = qo;
  reg_mon_on  = 1;
  reg_post_on = 1;

  // Window 1: limits on. The first cycles fill the rings.
  wait_cycles(500);
  t0 = cycle;
  wait_cycles(win);
  t1 = cycle;
  reg_check_bound("limited", 1, 0, t0, t1, r1_rate, r1_burst, max_chg);
  reg_check_bound("limited", 2, 1, t0, t1, r2_rate, r2_burst, max_chg);
  $display("fe reg: commands in the window: %0d %0d %0d %0d; ring 1 held at most %0d", reg_cmds(
           0, t0, t1), reg_cmds(1, t0, t1), reg_cmds(2, t0, t1), reg_cmds(3, t0, t1), reg_max_held);
  for (int r = 0; r < NSQ; r += 3) begin
    if (reg_cmds(r, t0, t1) < 4 * reg_cmds(1, t0, t1)) begin
      tb_fail($sformatf(
              "unlimited ring %0d: %0d commands, limited ring 1: %0d",
              r,
              reg_cmds(
                  r, t0, t1
              ),
              reg_cmds(
                  1, t0, t1
              )
              ));
    end
  end
  if (reg_max_held != CFG.PREFETCH) begin
    tb_fail($sformatf("ring 1 never filled its prefetch buffer (at most %0d)", reg_max_held));
  end

  // Window 2: ring 1's read bucket disabled mid-run.
  vif.ring_regs[1].rd_bkt_en <= 1'b0;
  wait_cycles(100);
  t2 = cycle;
  wait_cycles(win / 4);
  lim_rate  = real'(reg_bytes(1, 0, t0, t1)) / real'(t1 - t0);
  free_rate = real'(reg_bytes(1, 0, t2, cycle)) / real'(cycle - t2);
  $display("fe reg: ring 1 read bytes per cycle: %0.2f limited, %0.2f disabled", lim_rate,
           free_rate);
  if (free_rate < 2.0 * lim_rate) tb_fail("ring 1 not faster with its bucket disabled");

  // Window 3: enabled again at twice the rate (a rate change while running).
  vif.ring_regs[1].rd_rate   <= IDN_BKT_RATE_W'(2 * r1_rate);
  vif.ring_regs[1].rd_bkt_en <= 1'b1;
  wait_cycles(2);
  t3 = cycle;
  wait_cycles(win / 2);
  reg_check_bound("rate doubled", 1, 0, t3, cycle, 2 * r1_rate, r1_burst, max_chg);

  reg_post_on = 0;
  wait_cycles(2);
  vif.ring_regs[1].rd_bkt_en <= 1'b0;
  vif.ring_regs[2].wr_bkt_en <= 1'b0;
  wait_quiet();
  reg_mon_on = 0;
endtask

// Dispatch monitor: charge, ring order, descriptors held by ring 1.
always @(posedge clk) begin
  if (reg_mon_on && vif.rst_n && vif.cmd_valid) begin
    int unsigned tag;
    int unsigned sz;
    int unsigned ring;
    int unsigned idx;
    bit          wr;
    int unsigned bytes;
    tag = vif.cmd.tag;
    if (!fw.rec.exists(tag)) tb_fail($sformatf("command for unknown tag %0d", tag));
    ring = fw.rec[tag].ring;
    idx  = fw.rec[tag].idx;
    reg_charge(fw.rec[tag].d, reg_nodata, wr, bytes);
    sz = 1 << fw.sq_log[ring];
    if (reg_seen[ring] && idx != ((reg_prev_idx[ring] + 1) % sz)) begin
      tb_fail($sformatf("ring %0d: entry %0d dispatched after %0d", ring, idx, reg_prev_idx[ring]));
    end
    reg_seen[ring]     = 1;
    reg_prev_idx[ring] = idx;
    reg_ring_n[ring]++;
    reg_t.push_back(cycle);
    reg_ring.push_back(ring);
    reg_wr.push_back(wr);
    reg_bytes_q.push_back(bytes);
  end
  if (reg_mon_on) begin
    if (host.n_fdesc[1] - reg_ring_n[1] > reg_max_held) begin
      reg_max_held = host.n_fdesc[1] - reg_ring_n[1];
    end
    if (reg_max_held > CFG.PREFETCH) begin
      tb_fail($sformatf("ring 1 holds %0d fetched descriptors", reg_max_held));
    end
  end
end

// Posting: every ring kept backlogged (ring 1 may hold more tags than the others).
always @(posedge clk) begin
  if (reg_post_on) begin
    for (int r = 0; r < NSQ; r++) begin
      fw.ring_quota = (r == 1) ? reg_q1 : reg_qo;
      void'(fw.post_random(r));
    end
  end
end
