// idn_codec_test_vectors: every galois vector case of the configuration, decoded and
// encoded. First one job at a time (then sectors whose CRC field does not match, which
// only the CRC check rejects), then all cases back-to-back with t changing on every
// sector, on every channel port, with back-pressure on the buffer grants and the results.
class idn_codec_test_vectors extends idn_codec_test;
  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned tv[$];
    idn_ref_pkg::idn_ref_case cs[int unsigned][$];
    int unsigned ncase;
    t_list(tv);
    foreach (tv[i]) cases(tv[i], cs[tv[i]]);
    ncase = cs[tv[0]].size();
    // one at a time
    foreach (tv[i]) begin
      foreach (cs[tv[i]][k]) begin
        env.dec_case(cs[tv[i]][k], k % CFG.NUM_TAGS, k % idn_pkg::IDN_SMASK_W);
        env.drain(20000, "single decode");
        env.enc_case(cs[tv[i]][k], k % CFG.NUM_TAGS, k % idn_pkg::IDN_SMASK_W);
        env.drain(20000, "single encode");
      end
    end
    // the CRC check after a BCH decode that succeeds: a CRC field that does not match,
    // with 0, 1, t/2 and t errors, at every vector t
    foreach (tv[i]) begin
      int unsigned nerr[4];
      nerr = '{0, 1, tv[i] / 2, tv[i]};
      foreach (nerr[k]) begin
        env.dec_badcrc(tv[i], nerr[k], k, k);
        env.drain(20000, "single bad-CRC decode");
      end
    end
    $display("%s: single jobs done at cycle %0d", name, env.vif.cycle);
    // back-to-back, t changing every sector, back-pressure
    env.pressure(70, 60, 10);
    for (int unsigned k = 0; k < ncase; k++) begin
      foreach (tv[i]) begin
        if (k < cs[tv[i]].size()) begin
          env.dec_case(cs[tv[i]][k], (k + i) % CFG.NUM_TAGS, i);
          if (k % 2 == 0) env.enc_case(cs[tv[i]][k], (k + i + 1) % CFG.NUM_TAGS, i + 8);
        end
      end
    end
    env.drain(200000, "back-to-back vectors");
  endtask
endclass
