// sched_pgstarve: directed phase of the scheduler test (+pgstarve=1, slot pool on), before the
//   random phase: a program whose slot count is larger than the reads' while reads keep asking.
//   Scheduler chapter, Liveness: reads have priority over programs, but reads do not keep a
//   program from the port, and every queue entry is issued.
//   NR one-plane reads of a full page (plane 0) of every die are kept in flight, each posted
//   again as one completes; after WARM cycles one two-plane program of a full page (both
//   planes' sectors, one command) is posted to die 1 (+pgstarve=2: one plane, no larger than
//   the reads). Run with +free_gap (a read's slots freed one by one, as the DMA delivers its
//   sectors), so that the free count climbs a slot at a time and every read's count is
//   reached before the program's. Its OP_DONE must come within PG_BOUND cycles of its
//   acceptance, derived with T_RD = t_rd + CH_OP + SPP * free_gap (a read's die and channel
//   time and its slots' frees) and T_GRANT = 2 * T_RD (a read holding slots is at most second
//   in its die's line, so every chain held frees within it):
//   - at most RG_MAX = NUM_DIES * SCH_RD_OVT read grants go before the program's grant (each
//     die's reads at most SCH_RD_OVT times ahead, as at the die; Dispatch, rule 5), each
//     within T_GRANT, then the chains held drain to the program's count within one T_GRANT;
//   - then its fetch (FETCH_MAX), at most OVT_MAX reads of die 1 before it on the die
//     (Liveness, reads overtaking a ready operation), each T_RD, and its own t_pg + CH_OP.
//   Boot (t_rd 400, free_gap 32, t_pg 800): 33 * 1,256 + 150 + 10 * 628 + 900 = 48,778
//   cycles. The read grants from its acceptance to its grant must be at most RG_MAX (32 in
//   boot). Then the reads must go on: at least RD_AFTER of them complete within RD_WIN =
//   4 * T_GRANT cycles after the program's OP_DONE. The free count's range while the
//   program waits for its grant is printed.
class sched_pgstarve;
  sched_test t;
  localparam int NR = 3;  // reads kept in flight per die
  localparam int WARM = 3000;  // cycles of reads before the program
  localparam int RD_BLK = 40;  // the reads' first block (four blocks per die)
  localparam int PG_BLK = 50;  // the program's block
  localparam int PG_DIE = 1;  // the program's die
  localparam int SPP = CFG.PAGE_BYTES / CFG.SECTOR_BYTES;
  localparam int RG_MAX = NUM_DIES * idn_sched_pkg::SCH_RD_OVT;
  localparam int RD_AFTER = 2 * NUM_DIES;
  int t_rd, t_pg, t_grant, pg_bound, rd_win;
  int posted[NUM_DIES];  // reads posted per die
  int n_posted;  // reads posted in all
  bit feed;  // keep the reads in flight

  function new(sched_test test);
    t = test;
    t_rd = ((t.cfg.t_rd != 0) ? t.cfg.t_rd : READ_MAX) + CH_OP + SPP * t.cfg.free_gap;
    t_pg = ((t.cfg.t_pg != 0) ? t.cfg.t_pg : PROG_MAX) + CH_OP;
    t_grant = 2 * t_rd;
    pg_bound = (RG_MAX + 1) * t_grant + FETCH_MAX + OVT_MAX * t_rd + t_pg;
    rd_win = 4 * t_grant;
  endfunction

  function bit ps_read(idn_pkg::idn_cmd_t c);
    return (c.kind == idn_pkg::IDN_NOP_READ) && (c.block >= RD_BLK) && (c.block < RD_BLK + 4);
  endfunction

  // Reads of die d in flight (d < 0: of every die): busy, or in the front end's directed queue.
  function int in_flight(int d);
    int n = 0;
    foreach (t.sb.tags[g])
    if (t.sb.tags[g].busy && ps_read(t.sb.tags[g].cmd) && (d < 0 || t.sb.tags[g].cmd.die == d)) n++;
    foreach (t.fe.directed[i])
    if (ps_read(t.fe.directed[i]) && (d < 0 || t.fe.directed[i].die == d)) n++;
    return n;
  endfunction

  // Reads completed so far.
  function int rd_done();
    return n_posted - in_flight(-1);
  endfunction

  function idn_pkg::idn_cmd_t rd(int d);
    idn_pkg::idn_cmd_t c = t.dcmd_at(idn_pkg::IDN_NOP_READ, d, RD_BLK + posted[d] % 4, 2'b01);
    c.page = idn_pkg::IDN_PAGE_W'((posted[d] / 4) % 64);
    c.sect_mask = 32'((1 << SPP) - 1);
    return c;
  endfunction

  // One cycle; a read is posted again whenever fewer than NR of its die are in flight.
  task step();
    if (feed) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        if (in_flight(d) < NR) begin
          t.fe.directed.push_back(rd(d));
          posted[d]++;
          n_posted++;
        end
      end
    end
    t.cycle();
  endtask

  task run();
    idn_pkg::idn_cmd_t c;
    longint t0, t_res, t_end;
    int g, nsec, rd0, pg0, rd_res, rd_acc, nrd_end, f_min, f_max;
    bit two = (t.cfg.pgstarve != 2);
    if (!t.cfg.pool) t.sb.fail("pgstarve: the phase needs the slot pool model (+pool=1)");
    t.fe.rand_en = 0;
    foreach (posted[d]) posted[d] = 0;
    n_posted = 0;
    feed = 1;
    repeat (WARM) step();
    c = t.dcmd_at(idn_pkg::IDN_NOP_PROGRAM, PG_DIE, PG_BLK, two ? 2'b11 : 2'b01);
    t.fe.directed.push_back(c);
    // Accepted: the command leaves the directed queue (the reads posted meanwhile go behind).
    while (1) begin
      bit queued = 0;
      foreach (t.fe.directed[i]) if (t.fe.directed[i] == c) queued = 1;
      if (!queued) break;
      step();
    end
    g = t.fe.last_tag;
    nsec = $countones(c.sect_mask);
    t0 = t.cycles;
    rd0 = t.sb.n_res - t.sb.n_pg_res;
    pg0 = t.sb.n_pg_res;
    rd_acc = rd_done();
    rd_res = -1;
    t_res = 0;
    f_min = CFG.BUF_SECTORS;
    f_max = 0;
    while (!t.sb.tags[g].op_done) begin
      if (t.cycles - t0 > pg_bound) begin
        string r = "never reserved";
        if (rd_res >= 0) r = $sformatf("reserved after %0d cycles", t_res - t0);
        t.sb.fail($sformatf(
                  "pgstarve: program tag %0d (%0d sectors, die %0d) not done %0d cycles %s",
                  g,
                  nsec,
                  PG_DIE,
                  pg_bound,
                  $sformatf(
                      "after its acceptance: %s, %0d read grants, %0d reads done, free %0d to %0d",
                      r,
                      t.sb.n_res - t.sb.n_pg_res - rd0,
                      rd_done() - rd_acc,
                      f_min,
                      f_max
                  )
                  ));
      end
      if (rd_res < 0 && t.sb.n_pg_res != pg0) begin
        rd_res = t.sb.n_res - t.sb.n_pg_res - rd0;
        t_res  = t.cycles;
        if (rd_res > RG_MAX)
          t.sb.fail($sformatf(
                    "pgstarve: %0d read grants before the grant of program tag %0d (%0d allowed)",
                    rd_res,
                    g,
                    RG_MAX
                    ));
      end
      if (rd_res < 0 && t.mem.pool_free < f_min) f_min = t.mem.pool_free;
      if (rd_res < 0 && t.mem.pool_free > f_max) f_max = t.mem.pool_free;
      step();
    end
    t_end = t.cycles;
    $display("sched: pgstarve: tag %0d (%0d sectors) reserved after %0d cycles and %0d %s", g,
             nsec, t_res - t0, rd_res,
             $sformatf("read grants (free count %0d to %0d), done after %0d cycles (bound %0d)",
                       f_min, f_max, t_end - t0, pg_bound));
    // The reads go on after the program.
    nrd_end = rd_done();
    while (rd_done() - nrd_end < RD_AFTER) begin
      if (t.cycles - t_end > rd_win)
        t.sb.fail($sformatf(
                  "pgstarve: %0d reads done in the %0d cycles after the program (%0d required)",
                  rd_done() - nrd_end,
                  rd_win,
                  RD_AFTER
                  ));
      step();
    end
    $display("sched: pgstarve: %0d reads done %0d cycles after the program, %0d in the phase",
             RD_AFTER, t.cycles - t_end, rd_done());
    feed = 0;
    while (t.fe.directed.size() != 0 || t.sb.busy_count() != 0) step();
    t.fe.rand_en = 1;
  endtask
endclass
