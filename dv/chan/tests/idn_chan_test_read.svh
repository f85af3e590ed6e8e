// chan_read: single-plane page reads of whole pages on every die, with random t, plane,
// block and page, against pages filled with random bytes. Checks the slot contents of each
// sector (descrambled die bytes), every decode-job field and the read events.
class idn_chan_test_read extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int n = 0; n < 4 * ND; n++) begin
      int unsigned d = n % ND;
      int unsigned pl = $urandom_range(1);
      int unsigned blk = $urandom_range(50);
      int unsigned pg = $urandom_range(255);
      int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      fill_page(d, blk, pl, pg);
      env.issue(mk_read(d, 2'b01 << pl, blk, pg, smask_of(2'b01 << pl, 1'b0), t));
    end
    env.wait_idle();
  endtask
endclass
