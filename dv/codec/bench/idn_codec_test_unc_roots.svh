// idn_codec_test_unc_roots: sectors with t + 1 errors that fail only at the root count:
// the reference decoder's locator has a degree of at most t, so the sector reaches the
// Chien search, and at least one root among the n' positions (error words that a
// correction would write), but the root count differs from the degree. At every vector t:
// three such sectors one at a time (the last one with at least two roots), each UNC_ROOTS
// and its slot bit for bit as loaded, checked at the result and again after the codec is
// idle; then all vector t back-to-back, each root-failure sector between two correctable
// sectors of the same t (t errors), on every port, with back-pressure, so that released
// and discarded words pass the same correction queues. Prints the degree and root count
// of each single sector.
class idn_codec_test_unc_roots extends idn_codec_test;
  localparam int unsigned N_SINGLE = 3;
  localparam int unsigned N_MIXED = 4;  // root-failure sectors per t in the mixed phase

  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned tv[$];
    int unsigned deg;
    int unsigned roots;
    int unsigned tries;
    int unsigned n_unc;
    int unsigned n_before;
    int unsigned k;
    t_list(tv);
    env.pressure(100, 100, 0);
    n_unc = 0;
    k = 0;
    foreach (tv[i]) begin
      for (int unsigned s = 0; s < N_SINGLE; s++) begin
        idn_codec_job j;
        string msg;
        int unsigned nd;
        env.dec_unc_roots(tv[i], (s == N_SINGLE - 1) ? 2 : 1, k % CFG.NUM_TAGS, k % 32, deg, roots,
                          tries);
        k++;
        n_unc++;
        env.drain(20000, "single root-failure sector");
        if (env.sb.done.size() == 0) continue;
        j  = env.sb.done[$];
        nd = env.sb.init_diff(j, msg);
        if (nd != 0)
          env.sb.error(
              $sformatf(
              "%s: slot changed in %0d bytes after the codec went idle, %s", j.str(), nd, msg));
        $display("%s: t = %0d, %0d errors, reference degree %0d, %0d roots (%0d patterns drawn)",
                 name, tv[i], tv[i] + 1, deg, roots, tries);
      end
    end
    $display("%s: single sectors done at cycle %0d", name, env.vif.cycle);
    env.pressure(70, 60, 10);
    for (int unsigned r = 0; r < N_MIXED; r++) begin
      foreach (tv[i]) begin
        env.dec_random(tv[i], tv[i], 1'b0, k % CFG.NUM_TAGS, k % 32);
        k++;
        env.dec_unc_roots(tv[i], 1, k % CFG.NUM_TAGS, k % 32, deg, roots, tries);
        k++;
        n_unc++;
        env.dec_random(tv[i], tv[i], 1'b0, k % CFG.NUM_TAGS, k % 32);
        k++;
      end
    end
    env.drain(400000, "mixed root-failure sectors");
    if (env.sb.n_res.exists(idn_pkg::IDN_SR_UNC_ROOTS))
      n_before = env.sb.n_res[idn_pkg::IDN_SR_UNC_ROOTS];
    else n_before = 0;
    if (n_before != n_unc)
      env.sb.error($sformatf("%0d UNC_ROOTS results for %0d root-failure sectors", n_before, n_unc
                   ));
  endtask
endclass
