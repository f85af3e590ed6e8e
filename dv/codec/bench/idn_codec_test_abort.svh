// idn_codec_test_abort: random decode and encode traffic of several tags; once the jobs of
// one tag are all in the codec, that tag is aborted: each of its jobs is still reported
// once (so that its slot can be freed), every other job completes and checks. Repeated
// for a few tags.
class idn_codec_test_abort extends idn_codec_test;
  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  function bit tag_queued(int unsigned tag);
    foreach (env.dec_drv[c]) begin
      if (env.dec_drv[c].cur != null && env.dec_drv[c].cur.tag == tag) return 1'b1;
      foreach (env.dec_drv[c].q[i]) if (env.dec_drv[c].q[i].tag == tag) return 1'b1;
    end
    if (env.enc_drv.cur != null && env.enc_drv.cur.tag == tag) return 1'b1;
    foreach (env.enc_drv.q[i]) if (env.enc_drv.q[i].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    int unsigned rounds;
    rounds = 3;
    env.pressure(80, 40, 0);
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned victim;
      int unsigned other;
      int unsigned waited;
      victim = r + 1;
      other  = CFG.NUM_TAGS - 1 - r;
      for (int unsigned k = 0; k < 6; k++) begin
        int unsigned t;
        t = rand_t();
        env.dec_random(t, rand_nerr(t) % (t + 1), 1'b0, victim, k);
        env.dec_random(t, rand_nerr(t), 1'b0, other, k);
        if (k % 3 == 0) env.enc_random(t, victim, k + 8);
        if (k % 3 == 1) env.enc_random(t, other, k + 8);
      end
      waited = 0;
      while (tag_queued(
          victim
      ) && waited < 20000) begin
        @(negedge env.vif.clk);
        waited++;
      end
      repeat ($urandom_range(40)) @(negedge env.vif.clk);
      $display("%s: abort tag %0d at cycle %0d, %0d jobs in the codec", name, victim,
               env.vif.cycle, env.sb.pend.size());
      env.abort(victim);
      env.drain(200000, "after abort");
    end
    // a reused tag works again after its abort
    for (int unsigned k = 0; k < 4; k++) env.dec_random(CFG.T_MIN, 1, 1'b0, 1, k);
    env.drain(100000, "tag reused after abort");
    $display("%s: %0d jobs aborted in the codec and reported", name, env.sb.n_dropped);
  endtask
endclass
