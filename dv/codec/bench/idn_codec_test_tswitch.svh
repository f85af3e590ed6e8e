// idn_codec_test_tswitch: back-to-back decode sectors on every channel port with t
// changing on every sector (alternating T_MAX and T_MIN, on every port and over the ports,
// then random t) and t errors each,
// so sectors with a small t overtake large ones still in the solvers; every eighth sector
// has t + 1 errors. No back-pressure on the inputs; results drained at random.
class idn_codec_test_tswitch extends idn_codec_test;
  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned n;
    if (!$value$plusargs("njobs=%d", n)) n = 48;
    env.pressure(100, 70, 0);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned t;
      // jobs go to the ports in turn: the pattern alternates on each port as well
      if (k < n / 2) t = ((k + k / NCH) % 2 == 0) ? CFG.T_MAX : CFG.T_MIN;
      else t = rand_t();
      env.dec_random(t, (k % 8 == 7) ? t + 1 : t, 1'b0, k % CFG.NUM_TAGS, k % 32);
    end
    env.drain(400000, "t switching");
  endtask
endclass
