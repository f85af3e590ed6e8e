// chan_reset_traffic: random traffic cut by an asynchronous reset of the channel at a random
// cycle. During reset every output must be idle (no strobe, all chip enables high, no valid);
// the testbench forgets what was in flight and powers the dies up again; then a second
// round of random traffic must run clean.
class idn_chan_test_reset_traffic extends idn_chan_test_random;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    configure();
    for (int n = 0; n < 20; n++) one_op();
    repeat ($urandom_range(8000, 1500)) @(negedge env.vif.clk);
    env.vif.tb_rst_req = 1'b1;
    repeat (2) @(negedge env.vif.clk);
    env.flush();
    foreach (written[d]) written[d].delete();
    repeat (6) @(negedge env.vif.clk);
    env.vif.tb_rst_req = 1'b0;
    repeat (20) @(negedge env.vif.clk);
    for (int n = 0; n < 20; n++) one_op();
    env.wait_idle(4000000);
  endtask
endclass
