// chan_sector_mask: reads with random sector masks (single and two-plane): only the selected
// sectors cross the bus. The PHY model counts the data-out bytes of each die, which must be
// exactly A(t) per selected sector; slot contents and jobs are checked as in every read.
class idn_chan_test_sector_mask extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int round = 0; round < 4; round++) begin
      int unsigned exp[ND];
      foreach (env.phy.die[d]) env.phy.die[d].n_dout_data = 0;
      for (int d = 0; d < ND; d++) begin
        logic [1:0] pm = 2'(round % 3 + 1);
        int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
        idn_chan_op_rec r;
        fill_page(d, 7, 0, round);
        fill_page(d, 7, 1, round);
        r = mk_read(d, pm, 7, round, smask_of(pm, 1'b1), t);
        exp[d] = r.nsect * idn_area_bytes(CFG, t);
        env.issue(r);
      end
      env.wait_idle();
      for (int d = 0; d < ND; d++)
      if (env.phy.die[d].n_dout_data != exp[d])
        env.err($sformatf(
                "round %0d die %0d: %0d data-out bytes, %0d for the selected sectors",
                round,
                d,
                env.phy.die[d].n_dout_data,
                exp[d]
                ));
    end
  endtask
endclass
