// chan_read_2plane: two-plane reads (both planes, one tag per plane), whole pages and
// random sector subsets, on every die. Checks slots, decode jobs (tag of the sector's
// plane) and events carrying both tags.
class idn_chan_test_read_2plane extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int n = 0; n < 3 * ND; n++) begin
      int unsigned d = n % ND;
      int unsigned blk = $urandom_range(50);
      int unsigned pg = $urandom_range(255);
      int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      fill_page(d, blk, 0, pg);
      fill_page(d, blk, 1, pg);
      env.issue(mk_read(d, 2'b11, blk, pg, smask_of(2'b11, n >= ND), t));
    end
    env.wait_idle();
  endtask
endclass
