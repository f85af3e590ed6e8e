// idn_codec_test_reset: random traffic with back-pressure, then a reset of the codec in
// the middle of it (jobs in the lanes, solvers and result queue); afterwards a new batch of
// random jobs must complete and check, with no result of the old jobs. Repeated twice.
class idn_codec_test_reset extends idn_codec_test;
  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  int unsigned epoch;  // a batch stops submitting once the epoch it was started in ends

  task batch(int unsigned n, int unsigned my_epoch);
    for (int unsigned k = 0; k < n && epoch == my_epoch; k++) begin
      int unsigned t;
      t = rand_t();
      if (k % 4 == 3) env.enc_random(t, k % CFG.NUM_TAGS, k % 32);
      else env.dec_random(t, rand_nerr(t), 1'b0, k % CFG.NUM_TAGS, k % 32);
    end
  endtask

  virtual task body();
    env.pressure(80, 60, 10);
    epoch = 0;
    for (int r = 0; r < 2; r++) begin
      int unsigned n_before;
      fork
        batch(16, epoch);
      join_none
      repeat (300 + $urandom_range(600)) @(negedge env.vif.clk);
      $display("%s: reset at cycle %0d, %0d jobs in the codec", name, env.vif.cycle,
               env.sb.pend.size());
      epoch++;
      env.do_reset(4);
      repeat (3) @(negedge env.vif.clk);
      n_before = env.sb.done.size();
      batch(12, epoch);
      env.drain(300000, "after reset");
      if (env.sb.done.size() < n_before + 12)
        env.sb.error($sformatf(
                     "after reset: %0d of 12 jobs completed", env.sb.done.size() - n_before));
    end
  endtask
endclass
