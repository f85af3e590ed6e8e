// idn_codec_test_reset_offer: jobs offered while the reset is applied. The codec takes no job
// while the reset is applied (codec chapter, Codec top, Pipeline, Dispatch), so a job held
// valid through a reset must see no ready until the reset is released and is then taken and
// completed as any job. Each round runs random traffic, resets the codec in the middle of it
// with the drivers set to keep offering, and queues, while the reset is applied, a raw and an
// erased decode job (the shortcut path), a decoded job on every channel port and two encode
// jobs; the drivers fail the test on a ready while the reset is applied. After the release
// every job queued in the reset must complete and check, with no result of the jobs before
// it. Four rounds, with resets of 4 to 20 cycles.
class idn_codec_test_reset_offer extends idn_codec_test;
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

  // The drivers drop their jobs at the reset; the slots of the jobs not yet taken go back to
  // the pool (the scoreboard's flush frees those of the jobs taken).
  function void withdraw();
    foreach (env.dec_drv[c]) begin
      if (env.dec_drv[c].cur != null) env.sb.release_slot(env.dec_drv[c].cur.slot);
      foreach (env.dec_drv[c].q[i]) env.sb.release_slot(env.dec_drv[c].q[i].slot);
      env.dec_drv[c].flush();
    end
    if (env.enc_drv.cur != null) env.sb.release_slot(env.enc_drv.cur.slot);
    foreach (env.enc_drv.q[i]) env.sb.release_slot(env.enc_drv.q[i].slot);
    env.enc_drv.flush();
  endfunction

  function void offer(bit on);
    foreach (env.dec_drv[c]) env.dec_drv[c].offer_in_reset = on;
    env.enc_drv.offer_in_reset = on;
  endfunction

  virtual task body();
    env.pressure(80, 60, 10);
    epoch = 0;
    for (int r = 0; r < 4; r++) begin
      int unsigned n_before;
      int unsigned n_jobs;
      int unsigned hold;
      fork
        batch(12, epoch);
      join_none
      repeat (100 + $urandom_range(400)) @(negedge env.vif.clk);
      epoch++;
      // The reset, as env.do_reset, with the jobs queued while it is applied.
      @(negedge env.vif.clk);
      env.vif.rst_n <= 1'b0;
      withdraw();
      env.sb.flush();
      @(negedge env.vif.clk);
      env.bufm.flush();
      offer(1'b1);
      env.pressure(80, 60, 0);
      n_before = env.sb.done.size();
      env.dec_special(1'b1, rand_t(), 1, 0);
      env.dec_special(1'b0, rand_t(), 2, 1);
      for (int unsigned c = 0; c < NCH; c++) begin
        int unsigned t;
        t = rand_t();
        env.dec_random(t, $urandom_range(t), 1'b0, 3 + c, 2 + c);
      end
      env.enc_random(rand_t(), 3 + NCH, 2 + NCH);
      env.enc_random(rand_t(), 4 + NCH, 3 + NCH);
      n_jobs = NCH + 4;
      hold   = 4 + $urandom_range(16);
      repeat (hold) @(negedge env.vif.clk);
      $display("%s: round %0d, %0d jobs offered through a reset of %0d cycles", name, r, n_jobs,
               hold + 1);
      env.vif.rst_n <= 1'b1;
      @(negedge env.vif.clk);
      offer(1'b0);
      env.pressure(80, 60, 10);
      env.drain(300000, "after reset");
      if (env.sb.done.size() < n_before + n_jobs)
        env.sb.error($sformatf(
                     "after reset: %0d of the %0d jobs offered through it completed",
                     env.sb.done.size() - n_before,
                     n_jobs
                     ));
    end
  endtask
endclass
