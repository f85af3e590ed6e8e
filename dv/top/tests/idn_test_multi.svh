// idn_test_multi: several dies at once, two-plane merge, cache chains and same-block order.
// * Every die busy at once: one long program per die (all 32 dies on the datacenter
//   configuration) submitted together; operations of every die are on the dies at the same
//   time (issued minus finished, from the scheduler-channel boundary, reaches NUM_DIES), and
//   reads of all of them interleave on each channel.
// * Two-plane merge: two single-plane programs, then two single-plane reads, to plane 0 and
//   plane 1 of one block and page, queued behind a long erase of the die (merges are chosen
//   among ready operations), are each handed to the channel as one two-plane operation
//   carrying both tags; reads of the same page on two different blocks are not merged; a read
//   whose plane has an older program to that block pending is not merged ahead of it (the
//   read returns the new data).
// * Cache chains: four programs to four blocks of one die and then four reads of them, each
//   group queued behind a long erase of that die, run as cache program (15h) and cache read
//   (31h, 3Fh) chains in the die's command log, with every byte checked.
// * A program status failure in the middle of a cache program chain: only that command
//   completes PROG_FAIL; the others complete OK and read back.
// * Same-block order: program, read, erase, read, program, read of one page submitted back to
//   back: each read returns what the order says (new data, then erased, then the new data).
class idn_test_multi extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(8_000_000);
  endfunction

  function int unsigned max_busy();
    int unsigned busy[int];
    int unsigned n = 0, mx = 0;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      int key = e.ch * DPC + e.ldie;
      if (e.what == 0 && e.kind == int'(IDN_NOP_PROGRAM)) begin
        if (!busy.exists(key) || busy[key] == 0) n++;
        busy[key] = 1;
      end else if (e.what == 1 && e.kind == int'(IDN_EV_OP_DONE) && busy.exists(
              key
          ) && busy[key] != 0) begin
        busy[key] = 0;
        n--;
      end
      if (n > mx) mx = n;
    end
    return mx;
  endfunction

  task all_dies();
    idn_cmd p[$], r;
    int unsigned t = CFG.T_MIN;
    int unsigned mx;
    env.set_die_times(800, 30000, 4000);
    idn_unit_probe::chev.delete();
    for (int d = 0; d < NUM_DIES; d++) begin
      idn_cmd c = mk(IDN_OPC_PROGRAM, d, 2'b01, 100, 0, '0, t);
      env.fw.submit(c, d % 4, -1, 0);
      p.push_back(c);
    end
    for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    env.fw.wait_idle(4_000_000);
    mx = max_busy();
    idn_env_log::info("test", $sformatf("%0d of %0d dies programming at once", mx, NUM_DIES));
    if (mx == NUM_DIES) env.cov.sample_event(idn_cov::EV_ALL_DIES_BUSY);
    if (mx != NUM_DIES)
      idn_env_log::err("test", $sformatf("at most %0d of %0d dies busy at once", mx, NUM_DIES));
    fast_nand();
    foreach (p[j]) begin
      r = mk(IDN_OPC_READ, p[j].die, 2'b01, 100, 0, '0, t);
      env.fw.submit(r, j % 4, -1, 0);
    end
    for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    env.fw.wait_idle(4_000_000);
  endtask

  // A long erase of another block keeps die d busy, so that the commands submitted next are
  // all queued, reserved and fetched when the die becomes free (merge and cache decisions
  // are taken among ready operations).
  task occupy(int unsigned d, int unsigned blk, output idn_cmd e);
    env.set_die_times(800, 3000, 25000);
    e = mk(IDN_OPC_ERASE, d, 2'b01, blk, 0);
    env.fw.submit(e, 3);
    env.wait_core(300);
  endtask

  function bit merged(idn_nop_e kind, int unsigned a, int unsigned b);
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.what == 0 && e.kind == int'(kind) &&
          ((e.tag0 == a && e.tag1 == b) || (e.tag0 == b && e.tag1 == a)))
        return 1;
    end
    return 0;
  endfunction

  task merge();
    idn_cmd a, b, ra, rb, pb, e;
    int unsigned t = CFG.T_MIN + 1;
    int unsigned d = (NUM_DIES > 1) ? 1 : 0;
    if (CFG.PLANES < 2) return;
    idn_unit_probe::chev.delete();
    occupy(d, 119, e);
    a = mk(IDN_OPC_PROGRAM, d, 2'b01, 110, 2, '0, t);
    b = mk(IDN_OPC_PROGRAM, d, 2'b10, 110, 2, '0, t);
    env.fw.submit(a, 0, -1, 0);
    env.fw.submit(b, 0, -1, 1);
    wait_done(a);
    wait_done(b);
    if (merged(IDN_NOP_PROGRAM, a.tag, b.tag)) env.cov.sample_event(idn_cov::EV_MERGE_PROG);
    else idn_env_log::err("test", "two single-plane programs of one page were not merged");
    wait_done(e);
    occupy(d, 119, e);
    ra = mk(IDN_OPC_READ, d, 2'b01, 110, 2, '0, t);
    rb = mk(IDN_OPC_READ, d, 2'b10, 110, 2, '0, t);
    env.fw.submit(ra, 0, -1, 0);
    env.fw.submit(rb, 0, -1, 1);
    wait_done(ra);
    wait_done(rb);
    wait_done(e);
    if (merged(IDN_NOP_READ, ra.tag, rb.tag)) env.cov.sample_event(idn_cov::EV_MERGE_READ);
    else idn_env_log::err("test", "two single-plane reads of one page were not merged");
    // Same page, different blocks: never one operation.
    a = mk(IDN_OPC_PROGRAM, d, 2'b10, 111, 2, '0, t);
    do_cmd(a, 1);
    occupy(d, 119, e);
    ra = mk(IDN_OPC_READ, d, 2'b01, 110, 2, '0, t);
    rb = mk(IDN_OPC_READ, d, 2'b10, 111, 2, '0, t);
    env.fw.submit(ra, 0, -1, 0);
    env.fw.submit(rb, 1, -1, 0);
    env.fw.doorbell(0);
    env.fw.doorbell(1);
    wait_done(ra);
    wait_done(rb);
    wait_done(e);
    if (merged(IDN_NOP_READ, ra.tag, rb.tag))
      idn_env_log::err("test", "reads of two blocks merged into one operation");
    // Plane 1 read behind a pending program of its block: not merged ahead of it.
    a = mk(IDN_OPC_PROGRAM, d, 2'b01, 112, 0, '0, t);
    do_cmd(a, 2);
    occupy(d, 119, e);
    pb = mk(IDN_OPC_PROGRAM, d, 2'b10, 112, 0, '0, t);
    ra = mk(IDN_OPC_READ, d, 2'b01, 112, 0, '0, t);
    rb = mk(IDN_OPC_READ, d, 2'b10, 112, 0, '0, t);
    env.fw.submit(pb, 2, -1, 0);
    env.fw.submit(ra, 2, -1, 0);
    env.fw.submit(rb, 2, -1, 1);
    wait_done(pb);
    wait_done(ra);
    wait_done(rb);
    wait_done(e);
    fast_nand();
  endtask

  function int unsigned n_op(idn_nand_pkg::idn_nand_die d, logic [7:0] op);
    int unsigned n = 0;
    foreach (d.cmd_log[j]) if (d.cmd_log[j].op == op) n++;
    return n;
  endfunction

  task chains();
    int unsigned d = 0;
    idn_nand_pkg::idn_nand_die dm = env.refm.die[d];
    idn_cmd p[4], r[4], e;
    int unsigned t = CFG.T_MIN;
    int unsigned n0;
    // Four blocks of one die (operations of one block are ordered one after the other, so a
    // chain needs independent commands), queued behind a long erase.
    dm.cmd_log.delete();
    occupy(d, 129, e);
    foreach (p[j]) begin
      p[j] = mk(IDN_OPC_PROGRAM, d, 2'b01, 120 + j, 0, '0, t);
      env.fw.submit(p[j], j, -1, 1);
    end
    foreach (p[j]) wait_done(p[j]);
    wait_done(e);
    occupy(d, 129, e);
    foreach (r[j]) begin
      r[j] = mk(IDN_OPC_READ, d, 2'b01, 120 + j, 0, '0, t);
      env.fw.submit(r[j], j, -1, 1);
    end
    foreach (r[j]) wait_done(r[j]);
    wait_done(e);
    idn_env_log::info("test", $sformatf(
                      "chains: %0d cache programs (15h), %0d cache reads (31h), %0d ends (3Fh)",
                      n_op(
                          dm, 8'h15
                      ),
                      n_op(
                          dm, 8'h31
                      ),
                      n_op(
                          dm, 8'h3F
                      )
                      ));
    if (n_op(dm, 8'h15) != 0) env.cov.sample_event(idn_cov::EV_CACHE_PROG);
    if (n_op(dm, 8'h31) != 0) env.cov.sample_event(idn_cov::EV_CACHE_READ);
    if (n_op(dm, 8'h15) == 0) idn_env_log::err("test", "no cache program in a program chain");
    if (n_op(dm, 8'h31) == 0 || n_op(dm, 8'h3F) == 0)
      idn_env_log::err("test", "no cache read (31h ... 3Fh) in a read chain");
    // A failure in the middle of a cache program chain: the second program fails.
    dm.cmd_log.delete();
    occupy(d, 129, e);
    env.set_die_times(800, 6000, 25000);
    n0 = dm.n_prog;
    foreach (p[j]) begin
      p[j] = mk(IDN_OPC_PROGRAM, d, 2'b01, 124 + j, 0, '0, t);
      env.fw.submit(p[j], j, -1, 1);
    end
    while (dm.n_prog == n0 && !p[0].done) @(negedge env.evif.clk_core);
    dm.fail_prog[0]++;
    p[1].exp_status = IDN_ST_PROG_FAIL;
    p[1].exp_result = 32'h1;
    begin
      idn_ref_page pr = env.refm.pg(d, 0, 125, 0);
      pr.set_all(idn_ref_page::PG_UNKNOWN);
    end
    foreach (p[j]) wait_done(p[j]);
    wait_done(e);
    if (n_op(dm, 8'h15) >= 2) env.cov.sample_event(idn_cov::EV_CACHE_PROG_FAIL);
    if (n_op(dm, 8'h15) < 2)
      idn_env_log::err("test", "the failing chain ran without cache programs");
    for (int j = 0; j < 4; j++) begin
      if (j == 1) continue;
      r[j] = mk(IDN_OPC_READ, d, 2'b01, 124 + j, 0, '0, t);
      do_cmd(r[j], j);
    end
    fast_nand();
  endtask

  task order();
    int unsigned d = NUM_DIES - 1;
    int unsigned t = CFG.T_MAX;
    idn_cmd c[$];
    c.push_back(mk(IDN_OPC_PROGRAM, d, 2'b11 & (CFG.PLANES > 1 ? 2'b11 : 2'b01), 130, 1, '0, t));
    c.push_back(mk(IDN_OPC_READ, d, 2'b01, 130, 1, '0, t));
    c.push_back(mk(IDN_OPC_ERASE, d, 2'b01, 130, 0));
    c.push_back(mk(IDN_OPC_READ, d, 2'b01, 130, 1, '0, t));
    c.push_back(mk(IDN_OPC_PROGRAM, d, 2'b01, 130, 1, '0, t));
    c.push_back(mk(IDN_OPC_READ, d, 2'b01, 130, 1, '0, t));
    foreach (c[j]) env.fw.submit(c[j], 3, -1, j == c.size() - 1);
    foreach (c[j]) wait_done(c[j]);
    // A plane-1 read of the page programmed first was not erased (erase of plane 0 only).
    if (CFG.PLANES > 1) begin
      idn_cmd r = mk(IDN_OPC_READ, d, 2'b10, 130, 1, '0, t);
      do_cmd(r, 3);
    end
  endtask

  task body();
    fast_nand();
    all_dies();
    merge();
    chains();
    order();
  endtask
endclass
