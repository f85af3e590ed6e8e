// sched_hot: directed phase of the scheduler test (+hot=1), before the random phase: a die
//   kept busy with reads while programs and an erase of the same die are posted. Scheduler
//   chapter, Dispatch, rule 5: reads go first, but at most eight reads (SCH_RD_OVT) are
//   issued on a die while an operation of it that is no read is ready, plus the read
//   already offered or being built when its turn comes and the cache follower owed then,
//   so at most ten per such operation issued meanwhile, and four more per suspend of a
//   program or erase running on the die (reads per suspend; Liveness).
//   NR reads of die 0 (two sectors each, over four blocks) are kept in flight, each posted
//   again as one completes; after WARM cycles round 0 posts three two-sector programs to
//   three other blocks of the die, round 1 an erase and two programs. For each of them the
//   reads of the die issued between its becoming ready (program: its data in the buffer;
//   erase: accepted, no older entry of its block) and its issue must stay within ten per
//   operation that is no read issued on the die meanwhile plus four per suspend issued
//   meanwhile (only die 0 has operations in this phase), and every round must end
//   within ROUND_MAX cycles while the reads keep coming.
class sched_hot;
  sched_test t;
  localparam int NR = 5;  // reads of the die kept in flight
  localparam int WARM = 2000;  // cycles of reads before the first round
  localparam int SUSP_RD = 4;  // reads run per suspend (OVT_MAX: reads per ready operation)
  localparam int ROUND_MAX = 60000;  // cycles a round may take
  localparam int RD_BLK = 60;  // the reads' first block (four blocks)
  localparam int DIE = 0;
  int posted;  // reads posted
  bit feed;  // keep the reads in flight

  // One operation that is no read under test: its tag, whether it is ready (counting) and
  // the die's read and other issue counts when it became ready.
  typedef struct {
    int g;
    bit rdy;
    int rd0;
    int nr0;
    int su0;
    longint t_rdy;
  } tgt_t;

  function new(sched_test test);
    t = test;
  endfunction

  function bit hot_read(idn_pkg::idn_cmd_t c);
    return (c.kind == idn_pkg::IDN_NOP_READ) && (c.die == DIE) && (c.block >= RD_BLK) &&
        (c.block < RD_BLK + 4);
  endfunction

  // Reads of the die in flight: busy, or waiting in the front end's directed queue.
  function int in_flight();
    int n = 0;
    foreach (t.sb.tags[g]) if (t.sb.tags[g].busy && hot_read(t.sb.tags[g].cmd)) n++;
    foreach (t.fe.directed[i]) if (hot_read(t.fe.directed[i])) n++;
    return n;
  endfunction

  function idn_pkg::idn_cmd_t cmd(idn_pkg::idn_nop_e k, int blk, int pg);
    idn_pkg::idn_cmd_t c = t.dcmd_at(k, DIE, blk, 2'b01);
    c.page = idn_pkg::IDN_PAGE_W'(pg);
    if (k != idn_pkg::IDN_NOP_ERASE) c.sect_mask = 32'h3;
    return c;
  endfunction

  // One cycle; a read is posted again whenever fewer than NR are in flight.
  task step();
    if (feed && in_flight() < NR) begin
      t.fe.directed.push_back(cmd(idn_pkg::IDN_NOP_READ, RD_BLK + posted % 4, (posted / 4) % 64));
      posted++;
    end
    t.cycle();
  endtask

  function int find_op(int blk);
    foreach (t.sb.tags[g]) begin
      if (t.sb.tags[g].busy && (t.sb.tags[g].cmd.die == DIE) && (t.sb.tags[g].cmd.block == blk))
        return g;
    end
    return -1;
  endfunction

  function bit started(int g);
    return t.sb.tags[g].issued || t.sb.tags[g].op_done;
  endfunction

  task round(int r, idn_pkg::idn_nop_e k0, idn_pkg::idn_nop_e k1, idn_pkg::idn_nop_e k2);
    idn_pkg::idn_nop_e k[3] = '{k0, k1, k2};
    tgt_t x[3];
    longint t0 = t.cycles;
    int rd_start = t.sb.n_rd_iss[DIE];
    int left = 3;
    for (int i = 0; i < 3; i++) t.fe.directed.push_back(cmd(k[i], 70 + 3 * r + i, r));
    foreach (x[i]) x[i] = '{g: -1, rdy: 0, rd0: 0, nr0: 0, su0: 0, t_rdy: 0};
    while (left != 0) begin
      step();
      if (t.cycles - t0 > ROUND_MAX)
        t.sb.fail($sformatf(
                  "hot round %0d: %0d of its operations not issued in %0d cycles (%0d reads %s",
                  r,
                  left,
                  ROUND_MAX,
                  t.sb.n_rd_iss[DIE] - rd_start,
                  "of the die issued meanwhile)"
                  ));
      left = 0;
      foreach (x[i]) begin
        if (x[i].g < 0) x[i].g = find_op(70 + 3 * r + i);
        if (x[i].g < 0) begin
          left++;
          continue;
        end
        // Ready: a program's data is in the buffer; an erase is queued and eligible. Counted
        // from three cycles later (the entry is ready one cycle after the pulse).
        if (!x[i].rdy && (k[i] == idn_pkg::IDN_NOP_ERASE || t.sb.tags[x[i].g].prog_ready)) begin
          if (x[i].t_rdy == 0) x[i].t_rdy = t.cycles;
          if (t.cycles >= x[i].t_rdy + 3) begin
            x[i].rdy = 1;
            x[i].rd0 = t.sb.n_rd_iss[DIE];
            x[i].nr0 = t.sb.n_nr_iss[DIE];
            x[i].su0 = t.sb.n_susp;
          end
        end
        if (x[i].rdy) begin
          bit s = started(x[i].g);
          int nrd = t.sb.n_rd_iss[DIE] - x[i].rd0;
          // Operations that are no read issued meanwhile, not counting this one.
          int nnr = t.sb.n_nr_iss[DIE] - x[i].nr0 - (s ? 1 : 0);
          int nsu = t.sb.n_susp - x[i].su0;
          if (nrd > OVT_MAX * (1 + nnr) + SUSP_RD * nsu)
            t.sb.fail($sformatf(
                      "hot round %0d: %0d reads of die %0d issued while tag %0d (kind %0d) %s",
                      r,
                      nrd,
                      DIE,
                      x[i].g,
                      k[i],
                      $sformatf(
                          "was ready, %0d other operations and %0d suspends meanwhile", nnr, nsu
                      )
                      ));
          if (!s) left++;
          else if (t.cfg.trace != 0)
            $display(
                "hot round %0d: tag %0d issued, %0d reads, %0d others meanwhile",
                r,
                x[i].g,
                nrd,
                nnr
            );
        end else begin
          left++;
        end
      end
    end
    $display("sched: hot round %0d: all issued after %0d cycles, %0d reads of the die meanwhile",
             r, t.cycles - t0, t.sb.n_rd_iss[DIE] - rd_start);
  endtask

  task run();
    t.fe.rand_en = 0;
    posted = 0;
    feed = 1;
    repeat (WARM) step();
    round(0, idn_pkg::IDN_NOP_PROGRAM, idn_pkg::IDN_NOP_PROGRAM, idn_pkg::IDN_NOP_PROGRAM);
    round(1, idn_pkg::IDN_NOP_ERASE, idn_pkg::IDN_NOP_PROGRAM, idn_pkg::IDN_NOP_PROGRAM);
    feed = 0;
    while (t.fe.directed.size() != 0 || t.sb.busy_count() != 0) step();
    t.fe.rand_en = 1;
  endtask
endclass
