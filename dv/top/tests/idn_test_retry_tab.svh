// idn_test_retry_tab: read retry through the 16-entry table (+mode=table or +mode=slverr).
// The retry feature address is enabled in the opcode table, the sixteen entries hold
// distinct levels and RETRY_DEFAULT a level of its own.
// table: sectors with t+1 errors that a read at one table entry clears: success at attempt
// k for k = 1..4 (retries k), with the first entry near the end of the table so that the
// walk wraps from entry 15 to 0; exhaustion (no entry clears, UNCORR with retries equal to
// the attempts allowed and the failed mask); two tags retrying on two dies at once. After
// each command the die's feature log holds exactly the levels of the entries walked, in
// order, then RETRY_DEFAULT (restored before the completion), and ordinary reads run at the
// default level (a level written twice in a row counts once: the sequencer chapter documents
// the repeated set features of a retry read).
// slverr: the host write of a retry attempt's sector data answers SLVERR: the command
// completes AXI_ERR, the retry sequence still ends with RETRY_DEFAULT written to the die
// (feature log), every buffer slot is free again and the die serves the next command.
class idn_test_retry_tab extends idn_test_base;
  localparam logic [7:0] FADDR = 8'h89;
  localparam logic [31:0] DEFLT = 32'h00C3_0000;
  int unsigned t;
  int unsigned n_redundant;  // repeated set features of the same level

  function new(idn_env env);
    super.new(env);
  endfunction

  function logic [31:0] lvl(int unsigned e);
    return env.regs.get(idn_reg_model::RETRY0 + 16'(4 * (e % 16)));
  endfunction

  // Feature log of the die since the command was submitted: the entries first .. first+n-1,
  // then the default.
  function void chk_log(idn_cmd c, int unsigned n);
    idn_nand_pkg::idn_nand_die d = env.refm.die[c.die];
    logic [31:0] got[$];
    logic [31:0] exp[$];
    int unsigned nrep = 0;
    // A retry read is preceded by set features on the bus and the scheduler also issues that
    // set features (sequencer chapter, choices): the same level written twice in a row is
    // one step of the walk.
    foreach (d.feat_log[j])
    if (d.feat_log[j].cyc >= c.submit_cyc && d.feat_log[j].addr == FADDR) begin
      if (got.size() != 0 && got[$] == d.feat_log[j].val) nrep++;
      else got.push_back(d.feat_log[j].val);
    end
    n_redundant += nrep;
    for (int unsigned a = 0; a < n; a++) exp.push_back(lvl(c.retry_first + a));
    if (n != 0) exp.push_back(DEFLT);
    if (got != exp) begin
      string s = "";
      foreach (got[j]) s = {s, $sformatf(" %08h", got[j])};
      idn_env_log::err("test", $sformatf(
                       "%s: retry levels written%s; %0d entries from %0d then %08h expected",
                       c.str(),
                       s,
                       n,
                       c.retry_first,
                       DEFLT
                       ));
    end
    if (d.read_level() != DEFLT)
      idn_env_log::err("test", $sformatf(
                       "%s: die read level %08h after the command", c.str(), d.read_level()));
  endfunction

  task chk_free(string when);
    env.wait_core(300);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  task setup();
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RETRY_FADDR), {23'd0, 1'b1, FADDR});
    for (int i = 0; i < 16; i++)
      env.regs.write(idn_reg_model::RETRY0 + 16'(4 * i), 32'h5A00_0000 + 32'(i * 32'h0001_0203));
    env.regs.write(idn_reg_model::RETRY_DEFAULT, DEFLT);
    env.sync_ctl();
    // The dies start at the default level (as after a power-on set features).
    foreach (env.refm.die[d]) env.refm.die[d].feat[int'(FADDR)] = DEFLT;
  endtask

  // Program a page on die d and plant in sector i (plane 0) t+1 errors cleared at entry e
  // (e < 0: cleared at no entry).
  task plant(int unsigned d, int unsigned blk, int unsigned pg, int unsigned i, int e);
    logic [31:0] l = (e < 0) ? 32'hFFFF_FFFF : lvl(e);
    env.refm.inject_errors(d, 0, blk, pg, i, t + 1, t, 0, 1, l);
  endtask

  task table_mode();
    idn_cmd p, r, r2;
    int unsigned d1 = NUM_DIES - 1;
    for (int k = 1; k <= 4; k++) begin
      int unsigned first = 13 + k;
      p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 60, k, '0, t);
      do_cmd(p, 0);
      plant(0, 60, k, k % SPP, first + k - 1);
      env.refm.inject_errors(0, 0, 60, k, (k + 1) % SPP, t, t);  // a corrected sector too
      r = mk(IDN_OPC_READ, 0, 2'b01, 60, k, '0, t);
      r.retry_ctl = 8'h80 | 8'(k + 1);  // one attempt more than needed
      r.retry_first = 8'(first % 16);
      do_cmd(r, 0);
      chk_log(r, k);
    end
    // Exhaustion: four attempts, no entry clears.
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 61, 0, '0, t);
    do_cmd(p, 1);
    plant(0, 61, 0, 0, -1);
    r = mk(IDN_OPC_READ, 0, 2'b01, 61, 0, '0, t);
    r.retry_ctl = 8'h84;
    r.retry_first = 8'd6;
    do_cmd(r, 1);
    chk_log(r, 4);
    // An ordinary read afterwards runs at the default level: no retry, no new level.
    r = mk(IDN_OPC_READ, 0, 2'b01, 60, 1, '0, t);
    do_cmd(r, 0);
    chk_log(r, 0);
    // Two tags retrying on two dies at once (different channels when there are several).
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 62, 0, '0, t);
    do_cmd(p, 2);
    plant(0, 62, 0, 1, 3);
    p = mk(IDN_OPC_PROGRAM, d1, 2'b01, 62, 0, '0, t);
    do_cmd(p, 3);
    plant(d1, 62, 0, 2, 5);
    r = mk(IDN_OPC_READ, 0, 2'b01, 62, 0, '0, t);
    r.retry_ctl = 8'h83;
    r.retry_first = 8'd1;  // clears at attempt 3
    r2 = mk(IDN_OPC_READ, d1, 2'b01, 62, 0, '0, t);
    r2.retry_ctl = 8'h82;
    r2.retry_first = 8'd4;  // clears at attempt 2
    env.fw.submit(r, 2);
    env.fw.submit(r2, 3);
    wait_done(r);
    wait_done(r2);
    chk_log(r, 3);
    chk_log(r2, 2);
    chk_free("after the retries");
  endtask

  task slverr_mode();
    idn_cmd p, r;
    int unsigned i = 1;  // failing sector, buffer position 1
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 63, 0, '0, t);
    do_cmd(p, 0);
    plant(0, 63, 0, i, 7);
    env.refm.inject_errors(0, 0, 63, 0, 0, t / 2, t);
    r = mk(IDN_OPC_READ, 0, 2'b01, 63, 0, '0, t);
    r.retry_ctl = 8'h83;
    r.retry_first = 8'd6;  // clears at attempt 2
    env.fw.alloc(r, r.need_bytes());
    // Only the retry attempt writes the failing sector's buffer: SLVERR on all of it.
    for (int unsigned o = i * S; o < (i + 1) * S; o += 64)
      env.mem.add_err(r.host_addr(o), r.host_addr(o) + 64, IDN_AXI_SLVERR, 0, 1, -1);
    env.fw.submit(r, 0);
    env.refm.expect_axi_err(r);
    env.cov.sample_event(idn_cov::EV_SLVERR_RETRY);
    wait_done(r);
    env.wait_core(2000);
    begin
      idn_nand_pkg::idn_nand_die d = env.refm.die[0];
      int unsigned nlv = 0;
      logic [31:0] last = 32'hDEAD_BEEF;
      foreach (d.feat_log[j])
      if (d.feat_log[j].cyc >= r.submit_cyc && d.feat_log[j].addr == FADDR) begin
        nlv++;
        last = d.feat_log[j].val;
      end
      if (nlv < 2 || last != DEFLT)
        idn_env_log::err("test", $sformatf(
                         "SLVERR in a retry: %0d levels written, last %08h, default %08h expected",
                         nlv,
                         last,
                         DEFLT
                         ));
      if (d.read_level() != DEFLT)
        idn_env_log::err("test", $sformatf("die read level %08h after the AXI error", d.read_level()
                         ));
    end
    chk_free("after the AXI error in a retry");
    // The die serves the next command: the same page with retry, then a new page.
    r = mk(IDN_OPC_READ, 0, 2'b01, 63, 0, '0, t);
    r.retry_ctl = 8'h83;
    r.retry_first = 8'd6;
    do_cmd(r, 0);
    chk_log(r, 2);
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 63, 1, '0, t);
    do_cmd(p, 1);
    r = mk(IDN_OPC_READ, 0, 2'b01, 63, 1, '0, t);
    do_cmd(r, 1);
    chk_free("at the end");
  endtask

  task body();
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "table";
    t = CFG.T_MIN + 1;
    fast_nand();
    setup();
    if (mode == "slverr") slverr_mode();
    else table_mode();
    idn_env_log::info("test", $sformatf("%0d repeated set features of the same level", n_redundant
                      ));
  endtask
endclass
