// idn_test_cb_self: a copyback onto its own source page (copyback chapter, Front end:
// validation; interface chapter, Descriptor). A copyback whose destination die, block and
// page are its source's is invalid: it completes INVALID at once and reaches no die (no
// page read command on the source die), one plane and two planes, with the destination t
// equal to the source t and different from it. The source page is read back afterwards with
// its data (the reference model's). The copybacks that differ from the source in one field
// only (another page of the block, the same page of another block, the same page of another
// die) are valid and complete OK, their destinations read back.
class idn_test_cb_self extends idn_test_cb_base;
  localparam int unsigned BLK = 130;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(50);
  endfunction

  task body();
    int unsigned t = t_lo;
    int unsigned d_x = (NUM_CH > 1) ? DPC : ((DPC > 1) ? 1 : 0);
    idn_cmd cb, r;
    fast_nand();
    for (int np = 0; np < 2; np++) begin
      logic [1:0] pl = np ? planes2 : 2'b01;
      int unsigned b = BLK + 4 * np;
      if (np == 1 && CFG.PLANES < 2) break;
      prog_page(0, pl, b, 3, t);
      for (int k = 0; k < 2; k++) begin
        longint t0 = env.evif.ccyc;
        cb = mk_cb(0, pl, b, 3, '0, t, 0, b, 3, k ? t_hi : t);
        do_cmd(cb, k);
        req_status(cb, IDN_ST_INVALID, "copyback onto its own source page");
        if (n_ops(0, OP_READ2, t0) != 0)
          idn_env_log::err("test", $sformatf("%s: the source die received a page read", cb.str()));
        chk_no_prog_cmd(0, t0, "copyback onto its own source page");
      end
      // The source is intact.
      r = mk(IDN_OPC_READ, 0, pl, b, 3, '0, t);
      do_cmd(r, 2);
      // One field different: valid.
      cb_and_read(mk_cb(0, pl, b, 3, '0, t, 0, b, 4, t), 0);  // another page of the block
      cb_and_read(mk_cb(0, pl, b, 3, '0, t, 0, b + 1, 3, t), 1);  // same page, another block
      cb_and_read(mk_cb(0, pl, b, 3, '0, t, d_x, b, 3, t), 2);  // same page, another die
    end
    chk_free("after the copybacks onto their source pages");
  endtask
endclass
