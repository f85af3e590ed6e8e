// sched_cbdir: directed copyback phases of the scheduler test, before the random phase
// (slot pool on, suspend register off unless a part sets it).
//   +cbdir=1 (order): copybacks on one die (another block; the same block, another page), to
//     another die of the channel and to a die of another channel; a program of the source
//     page posted before (read after its OP_DONE), an erase of the destination block posted
//     before (program after it), a read of the destination block posted after (after the
//     copyback program's OP_DONE): the scoreboard's block order checks; two copybacks
//     crossing each other's blocks; with the quota at one two-plane page, a program, a
//     copyback to die 0 and a program of die 0 behind an erase are granted in command order; a
//     single-plane copyback next to a single-plane read and a program of the other plane of
//     its pages is never merged; with suspend enabled, a copyback read on a die busy with a
//     program causes no SUSPEND, and one posted with a host read does not run in the host
//     read's suspend window (channel model check).
//   +cbdir=2 (abort): one copyback of die 0 to die 1 aborted at each phase: queued before the
//     grant (both entries cut, no chain, no outcome), granted and not issued, read issued,
//     outcome decided and held (CB_WAIT), fetch accepted (re-encode), data ready, program
//     issued, and in the cycle the reservation port takes its request. Then, with die 0 busy
//     with an erase (which may not be suspended) so that the command is still queued, aborts
//     at acceptance: (a) a copyback of die 0 to die 1 aborted in its acceptance cycle, (b) one
//     aborted in the next cycle (its program entry's insert cycle), (c) an erase of die 0
//     aborted in its acceptance cycle, (d) one aborted a cycle later (control). An abort
//     applies to the commands of its tag accepted up to its cycle (its own cycle included),
//     and a queued entry is cut at its turn: no operation of the command is issued, the
//     CUT events (two for a copyback, one for an erase), no outcome, no reservation, every
//     credit back.
//   +cbdir=3 (deadlock, quota at one two-plane page): (1) the queues of dies 0 and 1 filled
//     with two-plane copybacks from 0 to 1 and from 1 to 0 on crossing blocks, behind an
//     erase on each die; (2) a copyback whose destination block has a read posted before it
//     that waits for its reservation while a program behind an erase holds the quota; (3) a
//     host read's retry sequence (three attempts) holding die 1 while copybacks to die 1
//     hold their slots. Each must complete within 60,000 cycles.
class sched_cbdir;
  sched_test t;
  localparam int PHASE_MAX = 60000;  // cycles each part may take
  localparam int SPP = CFG.PAGE_BYTES / CFG.SECTOR_BYTES;

  function new(sched_test test);
    t = test;
  endfunction

  function idn_pkg::idn_smask_t full(logic [1:0] pm);
    idn_pkg::idn_smask_t m = '0;
    for (int p = 0; p < 2; p++) if (pm[p]) m[p*16+:16] = 16'((1 << SPP) - 1);
    return m;
  endfunction

  function idn_pkg::idn_cmd_t cb(int src, int sblk, int spg, logic [1:0] pm, int dst, int dblk,
                                 int dpg);
    idn_pkg::idn_cmd_t c = '0;
    c.kind       = idn_pkg::IDN_NOP_COPYBACK;
    c.die        = idn_pkg::IDN_DIE_W'(src);
    c.plane_mask = pm;
    c.block      = 16'(sblk);
    c.page       = 16'(spg);
    c.sect_mask  = full(pm);
    c.t          = idn_pkg::idn_t_t'(CFG.T_MAX);
    c.dst_die    = idn_pkg::IDN_DIE_W'(dst);
    c.dst_block  = 16'(dblk);
    c.dst_page   = 16'(dpg);
    c.dst_t      = idn_pkg::idn_t_t'(CFG.T_MIN);
    return c;
  endfunction

  function idn_pkg::idn_cmd_t op(idn_pkg::idn_nop_e k, int die, int blk, int pg, logic [1:0] pm);
    idn_pkg::idn_cmd_t c = t.dcmd_at(k, die, blk, pm);
    c.page = 16'(pg);
    if (k == idn_pkg::IDN_NOP_PROGRAM) c.sect_mask = full(pm);
    // A read of sector 0 of each of its planes.
    if (k == idn_pkg::IDN_NOP_READ) c.sect_mask = {15'h0, pm[1], 15'h0, pm[0]};
    return c;
  endfunction

  // Sends one command and returns its tag.
  task post(idn_pkg::idn_cmd_t c, output int tg);
    t.fe.directed.push_back(c);
    while (t.fe.directed.size() != 0) t.cycle();
    tg = t.fe.last_tag;
  endtask

  task wait_issued(int tg);
    longint t0 = t.cycles;
    while (!t.sb.tags[tg].issued && !t.sb.tags[tg].op_done) begin
      if (t.cycles - t0 > PHASE_MAX) t.sb.fail($sformatf("tag %0d not issued", tg));
      t.cycle();
    end
  endtask

  task wait_idle(string what);
    longint t0 = t.cycles;
    while (t.sb.busy_count() != 0 || t.rec.rq.size() != 0 || t.rec.cbq.size() != 0) begin
      if (t.cycles - t0 > PHASE_MAX)
        t.sb.fail($sformatf("directed copyback part did not complete: %s", what));
      t.cycle();
    end
    $display("sched_cbdir: %s: %0d cycles", what, t.cycles - t0);
    repeat (100) t.cycle();
  endtask

  function void set_susp(bit en);
    t.sb.ctl.susp_en = en;
    t.vif.ctl <= t.sb.ctl;
  endfunction

  task order_part();
    int g, e0, p0, p1, cb0, r0;
    longint t0;
    int n_susp0;
    int dch = CFG.DIES_PER_CH;  // first die of channel 1
    // Destinations: one die (another block; the same block, another page), another die of
    // the channel, a die of another channel.
    post(cb(0, 0, 0, 2'b01, 0, 1, 0), g);
    wait_idle("same die, another block");
    post(cb(0, 2, 0, 2'b11, 0, 2, 1), g);
    wait_idle("same die, same block, another page");
    post(cb(0, 3, 0, 2'b10, 1, 3, 0), g);
    wait_idle("another die of the channel");
    post(cb(0, 4, 0, 2'b11, dch, 4, 0), g);
    wait_idle("a die of another channel");
    if (t.sb.n_cb_prog != 4) t.sb.fail("directed copybacks: not four programs issued");
    // Block order on both dies: a program of the source page and an erase of the destination
    // block posted before, a read of the destination block posted after.
    post(op(idn_pkg::IDN_NOP_PROGRAM, 0, 5, 0, 2'b11), p0);
    post(op(idn_pkg::IDN_NOP_ERASE, 1, 6, 0, 2'b11), e0);
    post(cb(0, 5, 0, 2'b11, 1, 6, 0), cb0);
    post(op(idn_pkg::IDN_NOP_READ, 1, 6, 0, 2'b01), r0);
    wait_idle("block order on both dies");
    // Two copybacks crossing each other's blocks.
    post(cb(0, 7, 0, 2'b11, 1, 8, 0), g);
    post(cb(1, 8, 0, 2'b11, 0, 7, 1), g);
    wait_idle("crossing copybacks");
    // Quota at one two-plane page: program, copyback, program of die 0 behind an erase;
    // the scoreboard's grant order check.
    post(op(idn_pkg::IDN_NOP_ERASE, 0, 9, 0, 2'b11), e0);
    wait_issued(e0);
    post(op(idn_pkg::IDN_NOP_PROGRAM, 0, 10, 0, 2'b11), p0);
    post(cb(1, 11, 0, 2'b11, 0, 11, 0), cb0);
    post(op(idn_pkg::IDN_NOP_PROGRAM, 0, 12, 0, 2'b11), p1);
    wait_idle("grant order with the quota at one page");
    if (t.sb.glog.size() < 3) t.sb.fail("grant order: grants not recorded");
    // No merge: behind an erase, a single-plane copyback (plane 0) next to a read of plane 1
    // of its source page and a program of plane 1 of its destination page.
    post(op(idn_pkg::IDN_NOP_ERASE, 0, 13, 0, 2'b11), e0);
    wait_issued(e0);
    post(op(idn_pkg::IDN_NOP_PROGRAM, 0, 15, 0, 2'b10), p0);
    post(cb(0, 14, 0, 2'b01, 0, 15, 0), cb0);
    post(op(idn_pkg::IDN_NOP_READ, 0, 14, 0, 2'b10), r0);
    wait_idle("no merge");
    // Suspend enabled: a copyback read on a die busy with a program causes no SUSPEND.
    set_susp(1);
    post(op(idn_pkg::IDN_NOP_PROGRAM, 0, 16, 0, 2'b11), p0);
    wait_issued(p0);
    n_susp0 = t.sb.n_susp;
    post(cb(0, 17, 0, 2'b01, 1, 17, 0), cb0);
    t0 = t.cycles;
    while (!t.sb.tags[cb0].cb_head_v) begin
      if (t.sb.n_susp != n_susp0) t.sb.fail("a copyback read caused a SUSPEND");
      if (t.cycles - t0 > PHASE_MAX) t.sb.fail("copyback read behind a program not issued");
      t.cycle();
    end
    if (t.sb.n_susp != n_susp0) t.sb.fail("a copyback read caused a SUSPEND");
    wait_idle("no suspend for a copyback read");
    // A host read suspends the program; the copyback read posted with it must not run in the
    // suspend window (the channel model fails it).
    post(op(idn_pkg::IDN_NOP_PROGRAM, 0, 18, 0, 2'b11), p0);
    wait_issued(p0);
    repeat (150) t.cycle();
    n_susp0 = t.sb.n_susp;
    post(cb(0, 19, 0, 2'b01, 1, 19, 0), cb0);
    post(op(idn_pkg::IDN_NOP_READ, 0, 20, 0, 2'b01), r0);
    wait_idle("copyback read and a host read's suspend window");
    if (t.sb.n_susp == n_susp0) t.sb.fail("the host read did not suspend the program");
    set_susp(0);
  endtask

  // One abort phase: a copyback of die 0 to die 1 on block blk, aborted once cond holds
  // (phase), then the expected end.
  task abort_one(int ph, int blk);
    int tg, e0, r0, e1;
    int prog0 = t.sb.n_cb_prog;
    int pg0 = t.sb.n_pg_res;
    int qcut0 = t.sb.n_cb_qcut;
    longint t0;
    string nm;
    case (ph)
      0: begin
        // Queued: the copyback's read entry depends on a read without slots (die 0 busy with
        // an erase that may not be suspended), so it cannot be granted.
        post(op(idn_pkg::IDN_NOP_ERASE, 0, blk + 1, 0, 2'b11), e0);
        wait_issued(e0);
        post(op(idn_pkg::IDN_NOP_READ, 0, blk, 0, 2'b01), r0);
      end
      1: begin
        post(op(idn_pkg::IDN_NOP_ERASE, 0, blk + 1, 0, 2'b11), e0);
        wait_issued(e0);
      end
      5: begin
        post(op(idn_pkg::IDN_NOP_ERASE, 1, blk + 1, 0, 2'b11), e1);
        wait_issued(e1);
      end
      default: ;
    endcase
    post(cb(0, blk, 0, 2'b01, 1, blk, 0), tg);
    // The command reaches the scheduler in the next cycle: its request comes later.
    if (ph == 7) t.mem.take_abort = tg;
    if (ph == 3) t.rec.cb_hold[tg] = 1;
    t0 = t.cycles;
    forever begin
      tag_wait_check(tg, t0);
      case (ph)
        0: if (t.cycles - t0 > 200) break;
        1: if (t.sb.n_pg_res > pg0) break;
        2: if (t.sb.tags[tg].issued) break;
        3: if (t.rec.cb_decided[tg]) break;
        4: if (t.sb.tags[tg].fetched) break;
        5: if (t.sb.tags[tg].prog_ready) break;
        6: if (t.sb.tags[tg].p_issued) break;
        7: if (t.sb.tags[tg].aborted) break;
        default: break;
      endcase
      t.cycle();
    end
    if (ph != 7) begin
      t.vif.abort_valid <= 1'b1;
      t.vif.abort_tag   <= idn_pkg::idn_tag_t'(tg);
      t.sb.tags[tg].aborted = 1;
      t.sb.n_abort++;
      // The front-end model drives the abort low again in its next step.
      t.cycle();
    end
    if (ph == 3) begin
      repeat (20) t.cycle();
      t.rec.cb_hold[tg] = 0;
    end
    nm = $sformatf("abort phase %0d", ph);
    wait_idle(nm);
    // Expected ends, from the copyback chapter's abort table.
    case (ph)
      0: begin
        if (!t.sb.tags[tg].r_cut || t.sb.tags[tg].cb_head_v || t.sb.tags[tg].cb_out ||
            t.sb.n_cb_qcut != qcut0 + 1)
          t.sb.fail("abort before the grant: both entries not cut or a read issued");
      end
      1, 2, 7: begin
        if (t.sb.tags[tg].r_cut || !t.sb.tags[tg].cb_head_v || !t.sb.tags[tg].cb_out ||
            t.sb.tags[tg].cb_ok || !t.sb.tags[tg].cb_disc || t.sb.n_cb_prog != prog0)
          t.sb.fail($sformatf("%s: the read did not run on to a discard without program", nm));
      end
      3, 4: begin
        if (!t.sb.tags[tg].cb_out || !t.sb.tags[tg].cb_ok || !t.sb.tags[tg].fetched ||
            t.sb.tags[tg].cb_disc || t.sb.tags[tg].prog_ready || t.sb.n_cb_prog != prog0)
          t.sb.fail($sformatf("%s: the re-encode did not end in error without program", nm));
      end
      5, 6: begin
        if (t.sb.n_cb_prog != prog0 + 1)
          t.sb.fail($sformatf("%s: the ready copyback program did not run", nm));
      end
      default: ;
    endcase
  endtask

  // One abort at acceptance: the command (a copyback of die 0 to die 1 when cbk, else an
  // erase of die 0) on block blk, posted while die 0 runs an erase, aborted dly cycles after
  // the cycle in which the front end presents it (0: its acceptance cycle).
  task acc_abort(bit cbk, int dly, int blk);
    int e0, tg;
    int cut0, qcut0, res0, out0, prog0;
    string nm = $sformatf("aborted %0d cycles after its acceptance", dly);
    // A conditional of two string literals is padded to the longer one: an if instead.
    if (cbk) nm = {"copyback ", nm};
    else nm = {"erase ", nm};
    post(op(idn_pkg::IDN_NOP_ERASE, 0, blk + 1, 0, 2'b11), e0);
    wait_issued(e0);
    cut0  = t.sb.n_cut;
    qcut0 = t.sb.n_cb_qcut;
    res0  = t.sb.n_res;
    out0  = t.sb.n_cb_out;
    prog0 = t.sb.n_cb_prog;
    if (cbk) post(cb(0, blk, 0, 2'b01, 1, blk, 0), tg);
    else post(op(idn_pkg::IDN_NOP_ERASE, 0, blk, 0, 2'b11), tg);
    // The front-end model has driven the command in this step: an abort driven now reaches
    // the scheduler in the same cycle. A copyback's gap cycle follows (no command).
    repeat (dly) t.cycle();
    t.vif.abort_valid <= 1'b1;
    t.vif.abort_tag   <= idn_pkg::idn_tag_t'(tg);
    t.sb.tags[tg].aborted = 1;
    t.sb.n_abort++;
    t.cycle();
    wait_idle(nm);
    if (t.sb.tags[tg].busy) t.sb.fail($sformatf("%s: the command did not complete", nm));
    if (t.sb.tags[tg].n_ops != 0)
      t.sb.fail($sformatf("%s: %0d operations of the command issued", nm, t.sb.tags[tg].n_ops));
    if (t.sb.n_cut - cut0 != (cbk ? 2 : 1))
      t.sb.fail($sformatf("%s: %0d CUT events, %0d expected", nm, t.sb.n_cut - cut0, cbk ? 2 : 1));
    if (t.sb.n_res != res0) t.sb.fail($sformatf("%s: a reservation was taken", nm));
    if (!t.fe.credits_full()) t.sb.fail($sformatf("%s: credits not all returned", nm));
    if (cbk && (!t.sb.tags[tg].r_cut || !t.sb.tags[tg].p_op_done || t.sb.tags[tg].cb_head_v ||
                t.sb.n_cb_qcut != qcut0 + 1 || t.sb.n_cb_out != out0 || t.sb.n_cb_prog != prog0))
      t.sb.fail($sformatf("%s: both entries not cut while queued, or an outcome or program", nm));
  endtask

  // While waiting for a phase: the copyback must not end before the abort.
  task tag_wait_check(int tg, longint t0);
    if (!t.sb.tags[tg].busy)
      t.sb.fail($sformatf("directed copyback %0d ended before its abort", tg));
    if (t.cycles - t0 > PHASE_MAX)
      t.sb.fail($sformatf("directed copyback %0d: phase not reached", tg));
  endtask

  task dl_part();
    int g, e0, e1, p1, r1;
    // (1) Crossing two-plane copybacks filling the queues of dies 0 and 1 behind erases.
    post(op(idn_pkg::IDN_NOP_ERASE, 0, 0, 0, 2'b11), e0);
    post(op(idn_pkg::IDN_NOP_ERASE, 1, 1, 0, 2'b11), e1);
    wait_issued(e0);
    wait_issued(e1);
    for (int i = 0; i < CFG.DIE_Q_DEPTH - 1; i++) begin
      if (i % 2 == 0) post(cb(0, 2, i, 2'b11, 1, 3, i), g);
      else post(cb(1, 3, i, 2'b11, 0, 2, i), g);
    end
    wait_idle("deadlock scenario 1: crossing copybacks behind erases");
    // (2) A read of the copyback's destination block posted before it waits for its
    // reservation (die 1 busy with an erase) while a program behind the erase holds the
    // quota.
    post(op(idn_pkg::IDN_NOP_ERASE, 1, 5, 0, 2'b11), e1);
    wait_issued(e1);
    post(op(idn_pkg::IDN_NOP_PROGRAM, 1, 6, 0, 2'b11), p1);
    post(op(idn_pkg::IDN_NOP_READ, 1, 7, 0, 2'b01), r1);
    post(cb(0, 8, 0, 2'b11, 1, 7, 1), g);
    wait_idle("deadlock scenario 2: destination read without slots, quota held");
    // (3) A host read of die 1 retried three times while copybacks to die 1 hold slots.
    post(op(idn_pkg::IDN_NOP_READ, 1, 9, 0, 2'b01), r1);
    t.rec.force_rt[r1] = 1;
    while (!t.sb.tags[r1].in_retry && t.sb.tags[r1].busy) t.cycle();
    post(cb(0, 10, 0, 2'b01, 1, 11, 0), g);
    post(cb(0, 10, 0, 2'b10, 1, 11, 0), g);
    wait_idle("deadlock scenario 3: retry sequence holding the destination die");
  endtask

  task run();
    t.fe.rand_en = 0;
    case (t.cfg.cbdir)
      1: order_part();
      2: begin
        for (int ph = 0; ph < 8; ph++) abort_one(ph, 20 + 2 * ph);
        acc_abort(1, 0, 40);
        acc_abort(1, 1, 42);
        acc_abort(0, 0, 44);
        acc_abort(0, 1, 46);
      end
      3: dl_part();
      default: t.sb.fail("unknown directed copyback phase");
    endcase
    t.fe.rand_en = 1;
  endtask
endclass
