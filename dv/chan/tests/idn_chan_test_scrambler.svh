// chan_scrambler: two-plane whole-page programs then read-back with the scrambler on: the die
// holds the scrambled bytes (differing from the slot bytes), and the read returns the slot
// bytes again; then the same with CTRL.SCR_EN = 0: the die holds the slot bytes as they are.
// (Sparse program masks are covered by chan_prog_mask.)
class idn_chan_test_scrambler extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int en = 1; en >= 0; en--) begin
      idn_chan_op_rec w[$];
      ctl.scr_en = en[0];
      apply();
      for (int d = 0; d < ND; d++) begin
        idn_chan_op_rec r = mk_prog(d, 2'b11, 40 + en, d, smask_of(2'b11, 1'b0), CFG.T_MIN);
        w.push_back(r);
        env.issue(r);
      end
      env.wait_idle();
      foreach (w[i]) begin
        int unsigned same = 0, a = idn_area_bytes(CFG, w[i].op.t);
        for (int k = 0; k < w[i].nsect; k++)
        for (int unsigned j = 0; j < a; j++)
        if (env.phy.die[w[i].op.ldie].peek(
                w[i].op.block, w[i].planes[k], w[i].op.page, w[i].idxs[k] * a + j
            ) == w[i].area[k].b[j])
          same++;
        if (en != 0 && same * 8 > w[i].nsect * a)
          env.err($sformatf("%s: %0d of %0d bytes unscrambled", w[i].str(), same, w[i].nsect * a));
        if (en == 0 && same != w[i].nsect * a)
          env.err($sformatf(
                  "%s: scrambler off, %0d of %0d bytes as written", w[i].str(), same, w[i].nsect * a
                  ));
        env.issue(mk_read(
                  w[i].op.ldie, 2'b11, w[i].op.block, w[i].op.page, w[i].op.sect_mask, w[i].op.t));
      end
      env.wait_idle();
    end
  endtask
endclass
