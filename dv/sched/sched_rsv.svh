// sched_rsv: directed phase of the scheduler test (+rsv=1, slot pool on), before the random
//   phase: a program-class reservation while reads of two channels keep the buffer full.
//   Scheduler chapter, Reservations: a program offered that fits the program room becomes
//   the program head at the latest at the first free port after a read grant that
//   overtook it, and reads and programs alternate when both fit; so, with reads no larger
//   than the program, at most three read grants go before its grant once it is offered
//   (one taken at the port when it is offered, one chosen in the cycle its fit appears, one
//   in the cycle its head opens).
//   NR one-plane reads of a full plane on each of die 0 and the first die of channel 1 are
//   kept in flight, each posted again as one completes; after WARM cycles each round posts
//   one command of a full plane to the die of channel 1 (rounds 0 and 1 a program, rounds 2
//   and 3 a copyback from die 0), once no program-class slot is held (the program room then
//   holds it), and counts the read-class grants from OFFER cycles after
//   its acceptance to its program-class grant: at most RD_MAX, and the grant within
//   ROUND_MAX cycles while the reads keep coming.
class sched_rsv;
  sched_test t;
  localparam int NR = 6;  // reads kept in flight per die
  localparam int WARM = 2000;  // cycles of reads before the first round
  localparam int OFFER = 4;  // cycles from acceptance to the die's registered offer
  localparam int RD_MAX = 3;  // read grants allowed before the program's
  localparam int ROUND_MAX = 20000;  // cycles a round may take to its grant
  localparam int RD_BLK = 60;  // the reads' first block (four blocks per die)
  localparam int SPP = CFG.PAGE_BYTES / CFG.SECTOR_BYTES;
  int d0, d1;
  int posted;  // reads posted
  bit feed;  // keep the reads in flight

  function new(sched_test test);
    t  = test;
    d0 = 0;
    d1 = (CFG.NUM_CH > 1) ? CFG.DIES_PER_CH : 1;
  endfunction

  function bit rsv_read(idn_pkg::idn_cmd_t c);
    return (c.kind == idn_pkg::IDN_NOP_READ) && (c.block >= RD_BLK) && (c.block < RD_BLK + 4);
  endfunction

  // Reads in flight: busy, or waiting in the front end's directed queue.
  function int in_flight(int die);
    int n = 0;
    foreach (t.sb.tags[g])
    if (t.sb.tags[g].busy && rsv_read(t.sb.tags[g].cmd) && (t.sb.tags[g].cmd.die == die)) n++;
    foreach (t.fe.directed[i]) if (rsv_read(t.fe.directed[i]) && (t.fe.directed[i].die == die)) n++;
    return n;
  endfunction

  function idn_pkg::idn_cmd_t rd(int die);
    idn_pkg::idn_cmd_t c = t.dcmd_at(idn_pkg::IDN_NOP_READ, die, RD_BLK + posted % 4, 2'b01);
    c.page = idn_pkg::IDN_PAGE_W'((posted / 4) % 64);
    c.sect_mask = 32'((1 << SPP) - 1);
    return c;
  endfunction

  // One cycle; a read is posted again whenever fewer than NR of its die are in flight.
  task step();
    if (feed) begin
      if (in_flight(d0) < NR) begin
        t.fe.directed.push_back(rd(d0));
        posted++;
      end
      if (in_flight(d1) < NR) begin
        t.fe.directed.push_back(rd(d1));
        posted++;
      end
    end
    t.cycle();
  endtask

  function idn_pkg::idn_cmd_t cmd(int r);
    idn_pkg::idn_cmd_t c = t.dcmd_at(idn_pkg::IDN_NOP_PROGRAM, d1, 70 + r, 2'b01);
    c.page = idn_pkg::IDN_PAGE_W'(r);
    if (r >= 2) begin
      c.kind      = idn_pkg::IDN_NOP_COPYBACK;
      c.die       = idn_pkg::IDN_DIE_W'(d0);
      c.block     = 16'(80 + r);
      c.t         = idn_pkg::idn_t_t'(CFG.T_MAX);
      c.dst_die   = idn_pkg::IDN_DIE_W'(d1);
      c.dst_block = 16'(70 + r);
      c.dst_page  = 16'(r);
      c.dst_t     = idn_pkg::idn_t_t'(CFG.T_MIN);
    end
    return c;
  endfunction

  task round(int r);
    longint t0 = t.cycles;
    int pg0, rd0, nrd, g;
    idn_pkg::idn_cmd_t c = cmd(r);
    // The earlier rounds' programs have given their slots back: the program room holds this
    // one from its acceptance on, so what it waits for is the free count alone.
    while (t.mem.prog_held != 0) step();
    t0 = t.cycles;
    t.fe.directed.push_back(c);
    // Accepted: the command leaves the directed queue (the reads posted meanwhile go behind).
    while (1) begin
      bit queued = 0;
      foreach (t.fe.directed[i]) if (t.fe.directed[i] == c) queued = 1;
      if (!queued) break;
      step();
    end
    g = t.fe.last_tag;
    repeat (OFFER) step();
    pg0 = t.sb.n_pg_res;
    rd0 = t.sb.n_res - t.sb.n_pg_res;
    while (t.sb.n_pg_res == pg0) begin
      if (t.cycles - t0 > ROUND_MAX)
        t.sb.fail($sformatf(
                  "rsv round %0d: tag %0d not granted in %0d cycles (%0d read grants meanwhile)",
                  r,
                  g,
                  ROUND_MAX,
                  t.sb.n_res - t.sb.n_pg_res - rd0
                  ));
      step();
    end
    nrd = t.sb.n_res - t.sb.n_pg_res - rd0;
    if (nrd > RD_MAX)
      t.sb.fail($sformatf(
                "rsv round %0d: %0d read grants before the program-class grant of tag %0d (%0d %s",
                r,
                nrd,
                g,
                RD_MAX,
                "allowed)"
                ));
    $display("sched: rsv round %0d: tag %0d granted after %0d cycles, %0d read grants meanwhile",
             r, g, t.cycles - t0, nrd);
  endtask

  task run();
    t.fe.rand_en = 0;
    posted = 0;
    feed = 1;
    repeat (WARM) step();
    for (int r = 0; r < 4; r++) round(r);
    feed = 0;
    while (t.fe.directed.size() != 0 || t.sb.busy_count() != 0 || t.rec.rq.size() != 0 ||
           t.rec.cbq.size() != 0)
      step();
    t.fe.rand_en = 1;
  endtask
endclass
