// idn_test_cb_base: helpers of the copyback tests (copyback chapter). mk_cb() builds a
// copyback descriptor (opcode 12, destination in idn_cb_dst_t); the reference model
// predicts its completion and moves the source's corrected sector data to the destination
// page, the scoreboard checks the destination page on the die after an OK completion and
// fails any AXI data transfer of the copyback. The helpers here check what the end-to-end
// checks do not see: the NAND commands a die received (command log), the free-count probe,
// the erased bytes beyond the last sector area of a destination page, and reads of the
// destination posted after the copyback.
virtual class idn_test_cb_base extends idn_test_base;
  localparam logic [7:0] OP_PROG1 = 8'h80;  // page program, first cycle
  localparam logic [7:0] OP_PROG_2P = 8'h81;  // two-plane program, second plane
  localparam logic [7:0] OP_READ2 = 8'h30;  // page read confirm
  int unsigned t_lo, t_hi;  // the two t of the t-changing cases (datacenter 40/72, boot 4/8)
  logic [1:0] planes2;  // both planes where the configuration has two

  function new(idn_env env);
    super.new(env);
    t_lo = (CFG.T_MAX >= 72) ? 40 : CFG.T_MIN;
    t_hi = (CFG.T_MAX >= 72) ? 72 : CFG.T_MAX;
    planes2 = (CFG.PLANES > 1) ? 2'b11 : 2'b01;
  endfunction

  function idn_cmd mk_cb(int unsigned sdie, logic [1:0] planes, int unsigned sblk, int unsigned spg,
                         logic [31:0] smask, int unsigned st, int unsigned ddie, int unsigned dblk,
                         int unsigned dpg, int unsigned dt);
    idn_cmd c = mk(IDN_OPC_COPYBACK, sdie, planes, sblk, spg, smask, st);
    if (smask == 0) c.sect_mask = full_mask(planes);
    c.dst_die = ddie;
    c.dst_block = dblk;
    c.dst_page = dpg;
    c.dst_t = dt;
    return c;
  endfunction

  // A program of the whole page (planes) at t, waited for.
  task prog_page(int unsigned die, logic [1:0] planes, int unsigned blk, int unsigned pg,
                 int unsigned t, int unsigned ring = 0);
    idn_cmd p = mk(IDN_OPC_PROGRAM, die, planes, blk, pg, '0, t);
    do_cmd(p, ring);
    if (p.cpl[1] != IDN_ST_OK)
      idn_env_log::err("test", $sformatf("%s: source program did not complete OK", p.str()));
  endtask

  // A read of the copyback's destination (its planes, whole pages, the destination t),
  // posted now; the reference model predicts the copied data.
  function idn_cmd mk_rd_dst(idn_cmd cb);
    return
        mk(IDN_OPC_READ, cb.dst_die, cb.plane_mask[1:0], cb.dst_block, cb.dst_page, '0, cb.dst_t);
  endfunction

  // The copyback completed with its prediction (the scoreboard reports the detail) and,
  // when OK, the destination read posted after it returns the source data.
  task cb_and_read(idn_cmd cb, int unsigned ring = 0, bit read_after = 1);
    idn_cmd r;
    do_cmd(cb, ring);
    if (!read_after || cb.exp_status != IDN_ST_OK) return;
    r = mk_rd_dst(cb);
    do_cmd(r, ring);
  endtask

  // NAND commands op received by die since cycle from (command log).
  function int unsigned n_ops(int unsigned die, logic [7:0] op, longint from);
    int unsigned n = 0;
    foreach (env.refm.die[die].cmd_log[j])
    if (env.refm.die[die].cmd_log[j].cyc >= from && env.refm.die[die].cmd_log[j].op == op) n++;
    return n;
  endfunction

  // No program command reached die since cycle from.
  function void chk_no_prog_cmd(int unsigned die, longint from, string what);
    int unsigned n = n_ops(die, OP_PROG1, from) + n_ops(die, OP_PROG_2P, from);
    if (n != 0)
      idn_env_log::err("test", $sformatf(
                       "%s: %0d program commands to die %0d, none expected", what, n, die));
  endfunction

  // Every buffer slot free (free-count probe), after the pipeline has drained.
  task chk_free(string when);
    env.wait_core(300);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  // Bytes of the destination page after the last sector area of t_dst are still erased
  // (0xFF), on each plane of the copyback: no byte of the source's longer areas was sent.
  function void chk_tail_erased(idn_cmd cb);
    int unsigned a = idn_area_bytes(CFG, cb.dst_t);
    int unsigned bad = 0;
    for (int p = 0; p < 2; p++) begin
      if (!cb.plane_mask[p]) continue;
      for (int unsigned j = SPP * a; j < idn_nand_pkg::PAGE_SIZE; j++)
      if (env.refm.die[cb.dst_die].peek(cb.dst_block, p, cb.dst_page, j) != 8'hFF) bad++;
    end
    if (bad != 0)
      idn_env_log::err(
          "test", $sformatf(
          "%s: %0d bytes after the last area (column %0d) are not erased", cb.str(), bad, SPP * a));
  endfunction

  // Operations the scheduler handed to channels for tag since cycle from (unit probe).
  function int unsigned n_chops(int unsigned tag, idn_nop_e kind, longint from);
    int unsigned n = 0;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.cyc < from || e.what != 0 || e.kind != kind) continue;
      if (e.tag0 == tag || e.tag1 == tag) n++;
    end
    return n;
  endfunction

  // The re-encode of an OK copyback (unit probe): one encode job per selected sector, each
  // with the destination t and the destination's address tag (copyback chapter, Codec).
  function void chk_ejobs(idn_cmd cb, longint from);
    idn_unit_probe::ejob_t q[$];
    idn_unit_probe::ejobs(cb.tag, from, q);
    if (q.size() != cb.nsect())
      idn_env_log::err("test", $sformatf(
                       "%s: %0d encode jobs, %0d expected", cb.str(), q.size(), cb.nsect()));
    for (int b = 0; b < 32; b++) begin
      int unsigned ds = idn_ref_model::dense(b);
      logic [31:0] at;
      int n = 0;
      if (!cb.sect_mask[b]) continue;
      at = idn_make_atag(
          IDN_DIE_W'(cb.dst_die),
          IDN_BLOCK_W'(cb.dst_block),
          IDN_PAGE_W'(cb.dst_page),
          IDN_SECT_W'(ds)
      );
      foreach (q[j]) begin
        if (q[j].sect != ds) continue;
        n++;
        if (q[j].t != cb.dst_t || q[j].atag != at)
          idn_env_log::err("test", $sformatf(
                           "%s: sector %0d encode job t %0d atag %08h, t %0d atag %08h expected",
                           cb.str(),
                           b,
                           q[j].t,
                           q[j].atag,
                           cb.dst_t,
                           at
                           ));
      end
      if (n != 1)
        idn_env_log::err("test", $sformatf("%s: sector %0d has %0d encode jobs", cb.str(), b, n));
    end
  endfunction

  // The retry setup of the retry tests: the read-retry feature address enabled, distinct
  // levels in the table, the default level zero.
  task retry_setup();
    localparam logic [7:0] FADDR = 8'h89;
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RETRY_FADDR), {23'd0, 1'b1, FADDR});
    for (int i = 0; i < 16; i++)
      env.regs.write(idn_reg_model::RETRY0 + 16'(4 * i), 32'h1000_0000 + 32'(i * 32'h0101));
    env.regs.write(idn_reg_model::RETRY_DEFAULT, 32'h0000_0000);
    env.sync_ctl();
  endtask

  // A test step whose outcome the test requires (not only the scoreboard).
  function void req_status(idn_cmd c, idn_status_e st, string what);
    idn_status_e got = idn_status_e'(c.cpl[1]);
    if (!c.done) idn_env_log::err("test", $sformatf("%s: %s: no completion", what, c.str()));
    else if (got != st)
      idn_env_log::err("test", $sformatf(
                       "%s: %s completed %s, %s expected", what, c.str(), got.name(), st.name()));
  endfunction
endclass
