// chan_credits: reads and programs on every die with a decode-job sink that takes a job in
// 3% of cycles and a buffer port granting 15% of requests, with long latencies. Nothing may
// be lost (no byte outside dqs_gate, every slot and job right): the receive credits must
// throttle the data-out requests.
class idn_chan_test_credits extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.dsink.p_ready = 3;
    env.bufm.p_ready = 15;
    env.bufm.lat = 4;
    env.nxt.p_ready = 30;
    env.fsink.p_ready = 20;
    for (int n = 0; n < 2 * ND; n++) begin
      int unsigned d = n % ND;
      fill_page(d, 8, 0, n);
      fill_page(d, 8, 1, n);
      env.issue(mk_read(d, 2'b11, 8, n, smask_of(2'b11, 1'b0), CFG.T_MAX));
      env.issue(mk_prog(d, 2'b01, 9, n, smask_of(2'b01, 1'b0), CFG.T_MAX));
    end
    env.wait_idle(4000000);
  endtask
endclass
