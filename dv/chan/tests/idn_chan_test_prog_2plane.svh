// chan_prog_2plane: two-plane programs (one tag per plane) of whole pages on every die;
// checks both planes' pages in the die, the frees and the events with both tags.
class idn_chan_test_prog_2plane extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int n = 0; n < 2 * ND; n++) begin
      int unsigned d = n % ND;
      int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      env.issue(mk_prog(d, 2'b11, 20 + n, 3 + n, smask_of(2'b11, 1'b0), t));
    end
    env.wait_idle();
  endtask
endclass
