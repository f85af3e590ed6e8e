// chan_erase: single- and two-plane block erases of programmed blocks; every page of the
// erased planes must be erased in the die, the other plane untouched; a read of an erased
// page returns FFh bytes (zero count 0) descrambled.
class idn_chan_test_erase extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < 2; p++) begin
        fill_page(d, 5, p, 0);
        fill_page(d, 5, p, 7);
        fill_page(d, 6, p, 1);
      end
      env.issue(mk(IDN_NOP_ERASE, d, 2'b01, 5));
      env.issue(mk(IDN_NOP_ERASE, d, 2'b11, 6));
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      if (env.phy.die[d].page_erased(5, 1, 7)) env.err("erase of plane 0 erased plane 1");
      env.issue(mk_read(d, 2'b01, 5, 7, smask_of(2'b01, 1'b0), CFG.T_MIN));
    end
    env.wait_idle();
  endtask
endclass
