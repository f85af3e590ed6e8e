// chan_prog_holes: programs (one or two planes, random t) whose sector masks have holes
// between selected sectors. With the change write column entry (85h) enabled, every hole is
// skipped by one change write column: the dies receive exactly the selected sectors' bytes
// (data-in bytes = selected sectors x A(t)) and one 85h per run after a plane's first; the
// selected sectors of the page hold the scrambled slot bytes at column i * A(t) (checked
// when each program retires) and every unselected position of the page is still erased
// (FFh in the die model's page). The same programs follow with the entry disabled: the
// holes are sent as FFh fills (data-in from the first to the last selected sector of each
// plane, no 85h). Every program is read back.
class idn_chan_test_prog_holes extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // Random mask of one plane with at least one hole: first and last selected, one between
  // them unselected.
  static function logic [IDN_SPP_MAX-1:0] holed_plane();
    logic [IDN_SPP_MAX-1:0] m = '0;
    int unsigned first = $urandom_range(SPP - 3);
    int unsigned last = $urandom_range(SPP - 1, first + 2);
    int unsigned hole = $urandom_range(last - 1, first + 1);
    for (int unsigned i = first; i <= last; i++) m[i] = $urandom_range(1);
    m[first] = 1'b1;
    m[last]  = 1'b1;
    m[hole]  = 1'b0;
    return m;
  endfunction

  // Data-in bytes and change write columns the programs of w need.
  static function void expect_din(idn_chan_op_rec w[$], bit wcol, output longint nbytes,
                                  output int unsigned nwcol);
    nbytes = 0;
    nwcol  = 0;
    foreach (w[n]) begin
      int unsigned a = idn_area_bytes(CFG, w[n].op.t);
      for (int p = 0; p < 2; p++) begin
        int first = -1, last = -1;
        if (!w[n].op.plane_mask[p]) continue;
        for (int i = 0; i < SPP; i++) begin
          if (!w[n].op.sect_mask[IDN_SPP_MAX*p+i]) continue;
          if (first < 0) first = i;
          else if (!w[n].op.sect_mask[IDN_SPP_MAX*p+i-1]) nwcol++;
          last = i;
        end
        if (wcol) begin
          for (int i = 0; i < SPP; i++) if (w[n].op.sect_mask[IDN_SPP_MAX*p+i]) nbytes += a;
        end else begin
          nbytes += longint'(last - first + 1) * a;
        end
      end
    end
    if (!wcol) nwcol = 0;
  endfunction

  task run_pass(bit wcol, int unsigned blk0);
    idn_chan_op_rec w[$];
    longint din0, din1, exp_bytes;
    int unsigned wc0, wc1, exp_wcol;
    ctl.opt[IDN_OPT_CHG_WCOL].en = wcol;
    apply();
    din0 = 0;
    wc0  = 0;
    foreach (env.phy.die[d]) begin
      din0 += env.phy.die[d].n_din_prog;
      wc0 += env.phy.die[d].n_wcol;
    end
    for (int n = 0; n < 4 * ND; n++) begin
      int unsigned d = n % ND;
      logic [1:0] pm = 2'(n % 3 + 1);
      int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      idn_smask_t m = '0;
      idn_chan_op_rec r;
      for (int p = 0; p < 2; p++) if (pm[p]) m[IDN_SPP_MAX*p+:IDN_SPP_MAX] = holed_plane();
      r = mk_prog(d, pm, blk0 + n, n, m, t);
      w.push_back(r);
      env.issue(r);
    end
    env.wait_idle();
    expect_din(w, wcol, exp_bytes, exp_wcol);
    din1 = 0;
    wc1  = 0;
    foreach (env.phy.die[d]) begin
      din1 += env.phy.die[d].n_din_prog;
      wc1 += env.phy.die[d].n_wcol;
    end
    $display("IDN-MEASURE chan_prog_holes (85h %0s): data-in bytes %0d (%0d expected), %s",
             wcol ? "on" : "off", din1 - din0, exp_bytes,
             $sformatf("change write columns %0d (%0d expected)", wc1 - wc0, exp_wcol));
    if (din1 - din0 != exp_bytes)
      env.err($sformatf("data-in bytes %0d, %0d expected", din1 - din0, exp_bytes));
    if (wc1 - wc0 != exp_wcol)
      env.err($sformatf("change write columns %0d, %0d expected", wc1 - wc0, exp_wcol));
    // Unselected positions stay erased.
    foreach (w[n]) begin
      int unsigned a = idn_area_bytes(CFG, w[n].op.t);
      for (int p = 0; p < 2; p++) begin
        int unsigned bad = 0;
        if (!w[n].op.plane_mask[p]) continue;
        for (int i = 0; i < SPP; i++) begin
          if (w[n].op.sect_mask[IDN_SPP_MAX*p+i]) continue;
          for (int unsigned c = i * a; c < (i + 1) * a; c++)
          if (env.phy.die[w[n].op.ldie].peek(w[n].op.block, p, w[n].op.page, c) != 8'hFF) bad++;
        end
        if (bad != 0)
          env.err($sformatf(
                  "%s: plane %0d: %0d bytes of unselected sectors programmed", w[n].str(), p, bad));
      end
    end
    foreach (w[i])
      env.issue(mk_read(
                w[i].op.ldie,
                w[i].op.plane_mask,
                w[i].op.block,
                w[i].op.page,
                w[i].op.sect_mask,
                w[i].op.t
                ));
    env.wait_idle();
  endtask

  virtual task body();
    random_backpressure(50);
    run_pass(1'b1, 80);
    run_pass(1'b0, 80 + 4 * ND);
    ctl.opt[IDN_OPT_CHG_WCOL].en = 1'b1;
    apply();
  endtask
endclass
