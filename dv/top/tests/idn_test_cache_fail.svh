// idn_test_cache_fail: a program status failure inside a cache program chain, end to end.
// Seven two-plane programs to seven blocks of one die are submitted back to back on one ring
// while a long erase holds the die, so that they are reserved and fetched when it ends and
// the scheduler runs them as a cache program chain (sequencer chapter: 80h .. 11h, 80h ..
// 15h per page, 10h for the last). Each program selects NSP sectors per plane, so that at
// least four programs fit the reset program quota at once (one sector per plane in boot,
// whose quota is one two-plane page; whole pages in the datacenter configuration). The die
// model fails plane 1 of the third program's page (a one-time failure of that page's
// address). Checks:
// * the chain: in the die's command log the programs' last confirms are, in the order the
//   channel took the operations (unit probe), 15h for the second and the third program (the
//   failing page is a cache page, behind a cache page) and 10h for the last; every confirm
//   is 15h exactly when the operation carried cache, and each program has its two 80h;
// * the third program, and only it, completes PROG_FAIL with plane mask 10b in its
//   result; the other six complete OK (reference model), and every page reads back right,
//   plane 0 of the failing program's page too;
// * nothing hangs (each completion within its limit) and no slot leaks: the buffer's free
//   count is back at BUF_SECTORS at the end.
class idn_test_cache_fail extends idn_test_base;
  localparam int unsigned NPROG = 7;
  localparam int unsigned FAIL_IDX = 2;  // the third program, in the middle of the chain
  localparam int unsigned BLK0 = 140;
  localparam int unsigned T_PROG = 5000;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(4_000_000);
  endfunction

  // Sectors per plane of each program: at least four two-plane programs within the reset
  // program quota (BUF_SECTORS / 2).
  static function int unsigned nsp();
    int unsigned n = CFG.BUF_SECTORS / 2 / (2 * 4);
    if (n > SPP) n = SPP;
    if (n == 0) n = 1;
    return n;
  endfunction

  static function logic [31:0] smask(logic [1:0] planes);
    logic [31:0] m = '0;
    for (int p = 0; p < 2; p++) if (planes[p]) m |= ((32'(1) << nsp()) - 1) << (IDN_SPP_MAX * p);
    return m;
  endfunction

  function int unsigned n_op(idn_nand_pkg::idn_nand_die d, logic [7:0] op);
    int unsigned n = 0;
    foreach (d.cmd_log[j]) if (d.cmd_log[j].op == op) n++;
    return n;
  endfunction

  task body();
    int unsigned d = NUM_DIES > 1 ? 1 : 0;
    int unsigned t = CFG.T_MIN + 1;
    idn_nand_pkg::idn_nand_die dm = env.refm.die[d];
    idn_cmd p[NPROG], r, e;
    int unsigned ord[$];  // program index in the order the channel took the operations
    bit cache_of[$];
    logic [7:0] conf[$];  // last confirm of each program in bus order (10h or 15h)
    int unsigned n80;
    fast_nand(800, T_PROG, 12000);
    idn_env_log::info("test", $sformatf(
                      "die %0d, %0d programs of %0d sectors per plane", d, NPROG, nsp()));
    dm.cmd_log.delete();
    idn_unit_probe::chev.delete();
    // The die is busy with an erase while the programs are reserved and fetched.
    e = mk(IDN_OPC_ERASE, d, 2'b01, BLK0 + 20, 0);
    env.fw.submit(e, 3);
    env.wait_core(300);
    dm.fail_prog_at[idn_nand_pkg::idn_nand_die::key(BLK0+FAIL_IDX, 1, FAIL_IDX)] = 1;
    for (int j = 0; j < NPROG; j++) begin
      p[j] = mk(IDN_OPC_PROGRAM, d, 2'b11, BLK0 + j, j, smask(2'b11), t);
      env.fw.submit(p[j], 0, -1, j == NPROG - 1);
    end
    // Expected completion of the failing page (the reference model predicted OK).
    p[FAIL_IDX].exp_status = IDN_ST_PROG_FAIL;
    p[FAIL_IDX].exp_result = 32'h2;
    begin
      idn_ref_page pr = env.refm.pg(d, 1, BLK0 + FAIL_IDX, FAIL_IDX);
      pr.set_all(idn_ref_page::PG_UNKNOWN);
    end
    foreach (p[j]) wait_done(p[j], 400_000);
    wait_done(e, 400_000);
    // The operations as the channel took them, and the confirms on the bus.
    foreach (idn_unit_probe::chev[k]) begin
      idn_unit_probe::chev_t v = idn_unit_probe::chev[k];
      if (v.what != 0 || v.kind != int'(IDN_NOP_PROGRAM)) continue;
      foreach (p[j])
      if (v.tag0 == p[j].tag) begin
        ord.push_back(j);
        cache_of.push_back(v.cache);
      end
    end
    foreach (dm.cmd_log[k])
      if (dm.cmd_log[k].op inside {8'h10, 8'h15}) conf.push_back(dm.cmd_log[k].op);
    n80 = n_op(dm, 8'h80);
    idn_env_log::info("test", $sformatf("confirms %p, operations %p, cache %p", conf, ord, cache_of
                      ));
    if (ord.size() != NPROG || conf.size() != NPROG || n80 != 2 * NPROG)
      idn_env_log::err("test", $sformatf(
                       "%0d program operations, %0d last confirms, %0d 80h; %0d, %0d, %0d expected",
                       ord.size(),
                       conf.size(),
                       n80,
                       NPROG,
                       NPROG,
                       2 * NPROG
                       ));
    else begin
      int pos = -1;
      foreach (ord[k]) begin
        if (ord[k] == FAIL_IDX) pos = k;
        if ((conf[k] == 8'h15) != cache_of[k])
          idn_env_log::err("test", $sformatf(
                           "operation %0d (program %0d): confirm %02h with cache %0d",
                           k,
                           ord[k],
                           conf[k],
                           cache_of[k]
                           ));
      end
      if (pos < 1 || pos >= NPROG - 1 || conf[pos-1] != 8'h15 || conf[pos] != 8'h15)
        idn_env_log::err("test", $sformatf(
                         "the failing program (operation %0d) is not in the middle of a chain", pos
                         ));
      if (conf[NPROG-1] != 8'h10) idn_env_log::err("test", "the chain does not end with 10h");
    end
    if (n_op(dm, 8'h15) != 0) env.cov.sample_event(idn_cov::EV_CACHE_PROG);
    if (n_op(dm, 8'h15) >= 2) env.cov.sample_event(idn_cov::EV_CACHE_PROG_FAIL);
    // Read back: every page, and plane 0 of the failing one.
    for (int j = 0; j < NPROG; j++) begin
      r = mk(
          IDN_OPC_READ,
          d,
          j == FAIL_IDX ? 2'b01 : 2'b11,
          BLK0 + j,
          j,
          smask(
              j == FAIL_IDX ? 2'b01 : 2'b11
          ),
          t
      );
      env.fw.submit(r, 1 + j % 3);
      wait_done(r, 400_000);
    end
    env.fw.wait_idle();
    env.wait_core(500);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%0d of %0d buffer slots free at the end", env.evif.buf_free, CFG.BUF_SECTORS
                       ));
    else
      idn_env_log::info("test", $sformatf("all %0d buffer slots free at the end", CFG.BUF_SECTORS));
  endtask
endclass
