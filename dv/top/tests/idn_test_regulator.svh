// idn_test_regulator: per-ring bandwidth regulators at the top level (front-end chapter,
// regulator section; register chapter, regulator registers). Four rings: ring 0 reads,
// unlimited; ring 1 reads, limited on its read bucket; ring 2 programs, limited on its
// program bucket; ring 3 reads posted open-loop (one command every P3 cycles), with a read
// limit twice its offered rate. Rings 0 to 2 keep CAP commands outstanding each; every
// command is one full plane (sectors x sector size bytes), over all dies in turn; reads and
// programs use disjoint blocks. The same traffic runs twice, regulators off, then on; each
// run measures, over a window of WIN cycles after WARM cycles, the bytes of the commands the
// scheduler accepts per ring (unit probe). Checks with the regulators on: a limited ring
// moves at most rate x WIN + burst + one command (the debt of credit then debt); the
// unlimited ring moves more than any limited ring; ring 3 moves the same with the
// regulators on as off within 2 %. Data checked by the scoreboard as usual. Datacenter:
// WIN = 100,000, rings 1 and 2 at 2 bytes per cycle, ring 3 one plane (16 KiB) every 2,000
// cycles; boot: WIN = 40,000 (a shorter run of the slower configuration), rings 1 and 2 at
// a quarter byte per cycle, ring 3 one plane (2 KiB) every 4,000 cycles. Bursts: two planes.
class idn_test_regulator extends idn_test_base;
  localparam int unsigned WARM = 5000;
  localparam int unsigned FRAC = 1 << IDN_BKT_FRAC_W;
  int unsigned win;
  int unsigned p3;  // cycles between ring 3 submissions
  int unsigned cap;  // outstanding commands of rings 0 to 2
  int unsigned reserve;  // tags kept free for ring 3
  int unsigned bytes_cmd;  // one full plane
  longint unsigned rate[4];  // register values, 16 fraction bits
  int unsigned burst[4];
  bit run_on;
  bit in_win;
  bit stop_mon;
  int unsigned ring_of[int];
  longint moved[2][4];  // [regulators on][ring], bytes in the window
  int unsigned n_rd;
  int unsigned n_pg;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.sq_log2 = 6;
    env.cfg.cq_log2 = 6;
    env.set_watchdog(20_000_000);
  endfunction

  task monitor(int unsigned ph);
    while (!stop_mon) begin
      @(negedge env.evif.clk_core);
      foreach (idn_unit_probe::chev[k]) begin
        idn_unit_probe::chev_t v = idn_unit_probe::chev[k];
        if (v.what != 2) continue;
        if (!ring_of.exists(v.tag0)) begin
          idn_env_log::err("test", $sformatf("dispatch of tag %0d, not submitted", v.tag0));
          continue;
        end
        if (in_win) moved[ph][ring_of[v.tag0]] += bytes_cmd;
      end
      idn_unit_probe::chev.delete();
    end
  endtask

  // Programs: each to a page of its own (die, then page, then block); reads: blocks that
  // are never programmed (erased data, checked by the scoreboard as any read).
  function idn_cmd next_cmd(int unsigned r, int unsigned k);
    int unsigned d = k % NUM_DIES;
    if (r == 2) begin
      int unsigned rest = n_pg / NUM_DIES;
      d = n_pg % NUM_DIES;
      n_pg++;
      return mk(IDN_OPC_PROGRAM, d, 2'b01, 300 + rest / 200, rest % 200);
    end
    n_rd++;
    return mk(IDN_OPC_READ, d, 2'b01, 100 + r, (n_rd / NUM_DIES) % 200);
  endfunction

  // Rings 0 to 2: CAP commands outstanding each; ring 3: one every p3 cycles.
  task feed();
    idn_cmd      q                     [3] [$];
    int unsigned k                     [4];
    longint      next3 = env.evif.ccyc;
    while (run_on) begin
      @(negedge env.evif.clk_host);
      for (int r = 0; r < 3; r++) begin
        while (q[r].size() > 0 && q[r][0].done) void'(q[r].pop_front());
        if (q[r].size() < cap && env.fw.tag_free.size() > reserve) begin
          idn_cmd c = next_cmd(r, k[r]++);
          env.fw.submit(c, r);
          ring_of[c.tag] = r;
          q[r].push_back(c);
        end
      end
      if (env.evif.ccyc >= next3 && env.fw.tag_free.size() > 0) begin
        idn_cmd c = next_cmd(3, k[3]++);
        env.fw.submit(c, 3);
        ring_of[c.tag] = 3;
        next3 += p3;
      end
    end
  endtask

  task set_regs(bit on);
    for (int r = 0; r < 4; r++) begin
      env.regs.write(env.regs.bkt(r, idn_reg_model::BKT_RD_RATE), 32'(rate[r]));
      env.regs.write(env.regs.bkt(r, idn_reg_model::BKT_RD_BURST), burst[r]);
      env.regs.write(env.regs.bkt(r, idn_reg_model::BKT_WR_RATE), 32'(rate[r]));
      env.regs.write(env.regs.bkt(r, idn_reg_model::BKT_WR_BURST), burst[r]);
    end
    // Ring 1: read bucket; ring 2: program bucket; ring 3: read bucket; ring 0: none.
    env.regs.write(env.regs.bkt(1, idn_reg_model::BKT_CTRL), on ? 32'h1 : 32'h0);
    env.regs.write(env.regs.bkt(2, idn_reg_model::BKT_CTRL), on ? 32'h2 : 32'h0);
    env.regs.write(env.regs.bkt(3, idn_reg_model::BKT_CTRL), on ? 32'h1 : 32'h0);
    env.regs.write(idn_reg_model::NODATA_CHARGE, 32'd512);
  endtask

  task phase(int unsigned ph);
    set_regs(ph == 1);
    idn_unit_probe::chev.delete();
    stop_mon = 0;
    run_on   = 1;
    fork
      monitor(ph);
      feed();
    join_none
    repeat (WARM) @(negedge env.evif.clk_core);
    in_win = 1;
    repeat (win) @(negedge env.evif.clk_core);
    in_win = 0;
    run_on = 0;
    env.fw.wait_idle(4_000_000);
    stop_mon = 1;
    repeat (10) @(negedge env.evif.clk_core);
    for (int r = 0; r < 4; r++) begin
      idn_env_log::info("test", $sformatf(
                        "regulators %s: ring %0d moved %0d bytes in %0d cycles (%.3f per cycle)",
                        ph ? "on" : "off",
                        r,
                        moved[ph][r],
                        win,
                        real'(moved[ph][r]) / real'(win)
                        ));
    end
  endtask

  task body();
    real lim;
    real lit;
    real d3;
    bit  dc = (CFG.NUM_TAGS > 64);
    win = dc ? 100_000 : 40_000;
    bytes_cmd = SPP * CFG.SECTOR_BYTES;
    cap = dc ? 24 : 3;
    reserve = dc ? 8 : 4;
    // Ring 3 offered: one plane per p3 cycles; limit twice that. Rings 1 and 2: a low rate.
    p3 = dc ? 2000 : 4000;
    rate[0] = 0;
    rate[1] = dc ? 2 * FRAC : FRAC / 4;
    rate[2] = dc ? 2 * FRAC : FRAC / 4;
    rate[3] = 2 * longint'(bytes_cmd) * FRAC / p3;
    foreach (burst[r]) burst[r] = 2 * bytes_cmd;
    fast_nand(800, 2000, 4000);
    phase(0);
    phase(1);
    for (int r = 1; r < 4; r++) begin
      lim = real'(rate[r]) / FRAC * win + burst[r] + bytes_cmd;
      lit = real'(rate[r]) / FRAC * win + burst[r];
      idn_env_log::info("test", $sformatf(
                        "ring %0d limited: %0d bytes, rate x window + burst %.0f, %s %.0f",
                        r,
                        moved[1][r],
                        lit,
                        "with one command",
                        lim
                        ));
      if (real'(moved[1][r]) > lim)
        idn_env_log::err("test", $sformatf(
                         "ring %0d moved %0d bytes, bound %.0f", r, moved[1][r], lim));
      if (moved[1][0] <= moved[1][r])
        idn_env_log::err("test", $sformatf(
                         "unlimited ring 0 moved %0d bytes, not more than ring %0d", moved[1][0], r
                         ));
    end
    d3 = (real'(moved[1][3]) - real'(moved[0][3])) / real'(moved[0][3]);
    idn_env_log::info("test", $sformatf(
                      "ring 3 under its limit: %0d bytes off, %0d on (%.2f %%)",
                      moved[0][3],
                      moved[1][3],
                      100.0 * d3
                      ));
    if (moved[0][3] == 0 || d3 > 0.02 || d3 < -0.02)
      idn_env_log::err("test", "ring 3 throughput with the regulators on differs by more than 2 %");
    if (moved[0][1] <= moved[1][1])
      idn_env_log::err("test", "ring 1 not slower with its regulator on");
  endtask
endclass
