// sched_erstarve: directed phase of the scheduler test (+erstarve), before the random phase:
//   an erase (+erstarve=1) or a read (+erstarve=2) of a die whose programs keep coming.
//   Scheduler chapter, Liveness: every queue entry is issued; Dispatch, rule 5 bounds the
//   reads that go before a ready program or erase, and the same bound, OVT_MAX operations
//   (SCH_RD_OVT, the one offered or being built when the turn comes and the cache follower
//   it owes), is taken here for the programs that go before a ready erase or read, with or
//   without cache programs (+cache_pg: a cache chain keeps the die on programs).
//   On die 0 of channel 1, page 0 of blocks 720 and 721 is programmed first; then np
//   single-plane two-sector programs of the die are kept in flight (pages in order over
//   blocks 700 to 703, block by block in turn), each posted again as one completes: three,
//   or four with cache programs, so that with the sequencer's pending register modelled
//   (+seq_room) a follower is ready whenever the register frees and the chain keeps getting
//   followers (checked before the target is posted: at least CHAIN_MIN programs of the die
//   in a row with cache). After WARM cycles the target is posted: an erase of block 720, or
//   a read of page 0 of block 720 (two sectors). With T_PG = t_pg + CH_OP (a program's die
//   and channel time), it must be issued within TGT_BOUND cycles of its acceptance: the
//   programs already issued then (the running one and, in a chain, the one pending behind
//   it: PG_HELD) and at most OVT_MAX programs after them, (PG_HELD + OVT_MAX) * T_PG, and for
//   a read the wait of a read for its reservation (Dispatch, rule 5: 255 cycles): at t_pg 800
//   9,900 cycles for the erase without cache programs, 10,800 with them, 11,055 for the
//   read. The programs of the die issued meanwhile are printed. Then the programs go on: at
//   least PG_AFTER of them complete within the target's own time (an erase's ERASE_MAX or
//   the read's t_rd, and CH_OP) and (PG_AFTER + 1) * T_PG cycles after its issue.
class sched_erstarve;
  sched_test t;
  localparam int WARM = 3000;  // cycles of programs before the target
  localparam int PG_BLK = 700;  // the programs' first block (four blocks)
  localparam int TGT_BLK = 720;  // the target's block (page 0 of 720 and 721 programmed)
  localparam int PG_AFTER = 4;
  localparam int RD_WAIT = 255;  // a read's wait for its reservation (Dispatch, rule 5)
  localparam int SETUP_MAX = 20000;  // cycles the first two programs may take
  localparam int CHAIN_MIN = 4;  // cache programs in a row before the target (cache_pg)
  int die;
  bit rd_mode;
  int np;  // programs kept in flight
  int pg_held;  // programs issued before the target that may still hold the die then
  int t_pg, t_tgt, tgt_bound, pg_win;
  int posted;  // stream programs posted
  bit feed;  // keep the programs in flight

  function new(sched_test test);
    t = test;
    die = CFG.DIES_PER_CH;  // die 0 of channel 1
    rd_mode = (t.cfg.erstarve == 2);
    t_pg = ((t.cfg.t_pg != 0) ? t.cfg.t_pg : PROG_MAX) + CH_OP;
    t_tgt = (rd_mode ? ((t.cfg.t_rd != 0) ? t.cfg.t_rd : READ_MAX) : ERASE_MAX) + CH_OP;
    np = (t.cfg.cache_pg != 0) ? 4 : 3;
    pg_held = (t.cfg.cache_pg != 0) ? 2 : 1;
    tgt_bound = (pg_held + OVT_MAX) * t_pg + (rd_mode ? RD_WAIT : 0);
    pg_win = t_tgt + (PG_AFTER + 1) * t_pg;
  endfunction

  function idn_pkg::idn_cmd_t cmd(idn_pkg::idn_nop_e k, int blk, int pg);
    idn_pkg::idn_cmd_t c = t.dcmd_at(k, die, blk, 2'b01);
    c.page = idn_pkg::IDN_PAGE_W'(pg);
    if (k != idn_pkg::IDN_NOP_ERASE) c.sect_mask = 32'h3;
    return c;
  endfunction

  function bit es_prog(idn_pkg::idn_cmd_t c);
    return (c.kind == idn_pkg::IDN_NOP_PROGRAM) && (c.die == die) && (c.block >= PG_BLK) &&
        (c.block < PG_BLK + 4);
  endfunction

  // Stream programs in flight: busy, or waiting in the front end's directed queue.
  function int in_flight();
    int n = 0;
    foreach (t.sb.tags[g]) if (t.sb.tags[g].busy && es_prog(t.sb.tags[g].cmd)) n++;
    foreach (t.fe.directed[i]) if (es_prog(t.fe.directed[i])) n++;
    return n;
  endfunction

  function int pg_done();
    return posted - in_flight();
  endfunction

  // One cycle; a program is posted again whenever fewer than np are in flight.
  task step();
    if (feed && in_flight() < np) begin
      t.fe.directed.push_back(cmd(idn_pkg::IDN_NOP_PROGRAM, PG_BLK + posted % 4, posted / 4));
      posted++;
    end
    t.cycle();
  endtask

  // Post c and wait for its acceptance (it leaves the directed queue); returns its tag.
  task post(idn_pkg::idn_cmd_t c, output int g);
    t.fe.directed.push_back(c);
    while (1) begin
      bit queued = 0;
      foreach (t.fe.directed[i]) if (t.fe.directed[i] == c) queued = 1;
      if (!queued) break;
      step();
    end
    g = t.fe.last_tag;
  endtask

  task run();
    longint t0, t_iss;
    int g, ga, gb, ps0, ps_iss, nr0, n_pg;
    string what = rd_mode ? "read" : "erase";
    t.fe.rand_en = 0;
    posted = 0;
    feed = 0;
    // Page 0 of blocks 720 and 721.
    t0 = t.cycles;
    post(cmd(idn_pkg::IDN_NOP_PROGRAM, TGT_BLK, 0), ga);
    post(cmd(idn_pkg::IDN_NOP_PROGRAM, TGT_BLK + 1, 0), gb);
    while (t.sb.tags[ga].busy || t.sb.tags[gb].busy) begin
      if (t.cycles - t0 > SETUP_MAX)
        t.sb.fail($sformatf(
                  "erstarve: page 0 of blocks %0d and %0d not programmed in %0d cycles",
                  TGT_BLK,
                  TGT_BLK + 1,
                  SETUP_MAX
                  ));
      step();
    end
    feed = 1;
    repeat (WARM) step();
    // Stimulus: with cache programs the die is in a chain that keeps getting followers.
    t0 = t.cycles;
    while (t.cfg.cache_pg != 0 && t.sb.n_pg_cache_run[die] < CHAIN_MIN) begin
      if (t.cycles - t0 > WARM)
        t.sb.fail($sformatf(
                  "erstarve: no chain of %0d cache programs on die %0d in %0d cycles",
                  CHAIN_MIN,
                  die,
                  2 * WARM
                  ));
      step();
    end
    post(rd_mode ? cmd(idn_pkg::IDN_NOP_READ, TGT_BLK, 0) : cmd(idn_pkg::IDN_NOP_ERASE, TGT_BLK, 0),
         g);
    t0  = t.cycles;
    ps0 = pg_done();
    nr0 = t.sb.n_nr_iss[die];
    while (!(t.sb.tags[g].issued || t.sb.tags[g].op_done)) begin
      if (t.cycles - t0 > tgt_bound)
        t.sb.fail($sformatf(
                  "erstarve: %s tag %0d of die %0d not issued %0d cycles after its acceptance %s",
                  what,
                  g,
                  die,
                  tgt_bound,
                  $sformatf(
                      "(cache programs %0d): %0d programs of the die issued, %0d done, %s",
                      t.cfg.cache_pg,
                      t.sb.n_nr_iss[die] - nr0,
                      pg_done() - ps0,
                      $sformatf(
                          "the last %0d with cache", t.sb.n_pg_cache_run[die]
                      )
                  )
                  ));
      step();
    end
    t_iss = t.cycles;
    // Operations of the die that are no read issued meanwhile: the stream's programs (and the
    // erase itself).
    n_pg  = t.sb.n_nr_iss[die] - nr0 - (rd_mode ? 0 : 1);
    $display("sched: erstarve: %s tag %0d issued %0d cycles after its acceptance (bound %0d), %s",
             what, g, t_iss - t0, tgt_bound,
             $sformatf("%0d programs of the die issued meanwhile (cache programs %0d)", n_pg,
                       t.cfg.cache_pg));
    // The programs go on after the target.
    ps_iss = pg_done();
    while (pg_done() - ps_iss < PG_AFTER) begin
      if (t.cycles - t_iss > pg_win)
        t.sb.fail($sformatf(
                  "erstarve: %0d programs done in the %0d cycles after the %s (%0d required)",
                  pg_done() - ps_iss,
                  pg_win,
                  what,
                  PG_AFTER
                  ));
      step();
    end
    $display("sched: erstarve: %0d programs done %0d cycles after the %s, %0d in the phase",
             PG_AFTER, t.cycles - t_iss, what, pg_done());
    feed = 0;
    while (t.fe.directed.size() != 0 || t.sb.busy_count() != 0) step();
    t.fe.rand_en = 1;
  endtask
endclass
