// sched_rtdir: directed retry phase of the scheduler test (+rtdir=1), before the random phase.
//   Restore per request: (1) a read retried with the retry feature address disabled (no
//   level set) ends with a done request without restore, and the address is enabled again
//   as the request goes to the port: the scheduler must issue no restore (the completion
//   does not wait for one); (2) a read retried with the address enabled (level set) ends
//   with a done request with restore, and the address is disabled as the request goes to
//   the port: the restore must be issued and the tag completes at its OP_DONE.
//   Port: five reads of die 0 and one each of dies 1 and 2 fail; their retry requests reach
//   the port back to back (die 0 first). Each request's wait at the port is measured and must
//   be zero (the recovery model fails any wait); the requests of dies 1 and 2 must start on
//   their dies (first SET_FEAT issued) before die 0 ends its first attempt, so they do not
//   wait behind die 0's queue.
class sched_rtdir;
  sched_test t;
  localparam int PHASE_MAX = 40000;  // cycles each part may take

  function new(sched_test test);
    t = test;
  endfunction

  function void set_faddr(bit en);
    t.sb.ctl.opt[idn_pkg::IDN_OPT_RETRY_FADDR].en = en;
    t.vif.ctl <= t.sb.ctl;
  endfunction

  // Sends single-plane reads (one per entry of dies) on blocks from blk and parks them.
  task reads(int dies[$], int blk, output int tags[$]);
    tags.delete();
    foreach (dies[i])
      t.fe.directed.push_back(t.dcmd_at(idn_pkg::IDN_NOP_READ, dies[i], blk + i, 2'b01));
    while (t.fe.directed.size() != 0) t.cycle();
    foreach (dies[i]) begin
      int tg = t.find_tag_at(dies[i], blk + i);
      t.rec.park[tg] = 1;
      tags.push_back(tg);
    end
  endtask

  task wait_parked(int n);
    longint t0 = t.cycles;
    while (t.rec.parked.size() < n) begin
      if (t.cycles - t0 > PHASE_MAX) t.sb.fail("directed reads did not end");
      t.cycle();
    end
  endtask

  task wait_idle();
    longint t0 = t.cycles;
    while (t.sb.busy_count() != 0 || t.rec.rq.size() != 0) begin
      if (t.cycles - t0 > PHASE_MAX) t.sb.fail("directed retry part did not complete");
      t.cycle();
    end
    repeat (200) t.cycle();
  endtask

  // One attempt, then the done request; the address is set to en_at_done in the cycle the
  // done request goes to the port.
  task one_retry(bit en_first, bit en_at_done, output int tg);
    int q[$];
    int d0[$] = '{0};
    longint t0;
    set_faddr(en_first);
    reads(d0, 30 + en_first, q);
    tg = q[0];
    wait_parked(1);
    t.rec.parked.delete();
    t.rec.send_retry(tg, 0);
    t0 = t.cycles;
    while (!t.sb.tags[tg].rt_final) begin
      if (t.cycles - t0 > PHASE_MAX) t.sb.fail("directed retry attempt did not end");
      t.cycle();
    end
    set_faddr(en_at_done);
  endtask

  task run();
    int tg, n_attempt_setf;
    int q[$];
    int dies[$];
    longint t0, first_end, start_t[$];
    t.fe.rand_en = 0;
    // (1) done without restore, address enabled again before the scheduler takes it.
    one_retry(0, 1, tg);
    if (t.sb.tags[tg].busy) t.sb.fail("done request without restore: command not complete");
    wait_idle();
    if (t.sb.tags[tg].n_setf != 0)
      t.sb.fail(
          $sformatf(
          "done request without restore: %0d SET_FEAT issued for tag %0d", t.sb.tags[tg].n_setf, tg
          ));
    $display("sched_rtdir: done without restore, address enabled at the port: no SET_FEAT");
    // (2) done with restore, address disabled before the scheduler takes it.
    one_retry(1, 0, tg);
    n_attempt_setf = t.sb.tags[tg].n_setf;
    wait_idle();
    if (!t.sb.tags[tg].def_issued || t.sb.tags[tg].n_setf != n_attempt_setf + 1)
      t.sb.fail($sformatf("done request with restore, address disabled: restore not issued"));
    $display("sched_rtdir: done with restore, address disabled at the port: restore issued");
    // Port: five requests for die 0, then one each for dies 1 and 2, back to back.
    set_faddr(1);
    dies = '{0, 0, 0, 0, 0, 1, 2};
    reads(dies, 40, q);
    wait_parked(dies.size());
    t.rec.parked.delete();
    foreach (q[i]) t.rec.send_retry(q[i], 0);
    t0 = t.cycles;
    first_end = 0;
    foreach (q[i]) start_t.push_back(0);
    while (t.sb.busy_count() != 0 || t.rec.rq.size() != 0) begin
      if (t.cycles - t0 > PHASE_MAX) t.sb.fail("directed port part did not complete");
      t.cycle();
      foreach (q[i]) if (start_t[i] == 0 && t.sb.tags[q[i]].n_setf != 0) start_t[i] = t.cycles;
    end
    // Die 0 is exclusive per attempt: its second attempt starts after its first ended.
    first_end = second_start(start_t);
    foreach (q[i])
      $display(
          "sched_rtdir: request of tag %0d (die %0d): first SET_FEAT %0d cycles after the burst",
          q[i],
          dies[i],
          start_t[i] - t0
      );
    $display("sched_rtdir: longest port wait %0d cycles over %0d requests; %s %0d cycles",
             t.rec.rq_wait_max, t.rec.n_rq, "die 0's second attempt started after", first_end - t0);
    for (int i = 5; i < 7; i++)
      if (start_t[i] == 0 || start_t[i] >= first_end)
        t.sb.fail($sformatf(
                  "retry request of die %0d started only after die 0's first attempt", dies[i]));
    repeat (200) t.cycle();
    t.fe.rand_en = 1;
  endtask

  // Start of the second of die 0's attempts (the first five requests).
  function longint second_start(longint st[$]);
    longint a = 0, b = 0;
    for (int i = 0; i < 5; i++) begin
      if (a == 0 || st[i] < a) begin
        b = a;
        a = st[i];
      end else if (b == 0 || st[i] < b) begin
        b = st[i];
      end
    end
    return b;
  endfunction
endclass
