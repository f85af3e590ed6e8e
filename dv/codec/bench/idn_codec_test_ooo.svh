// idn_codec_test_ooo: t changing between back-to-back sectors of different commands while
// earlier sectors are still in the solvers and the Chien engines. Each burst is one
// T_MAX sector with T_MAX errors followed at once by 2 NUM_LANES + 2 T_MIN sectors (T_MIN,
// 1 and T_MIN / 2 errors, a clean one, a root-failure pattern of T_MIN + 1 errors), then
// one sector at a random t with random errors, every sector with its own tag and sector
// index, spread over every channel port. The T_MIN sectors finish their solver and search
// long before the T_MAX sector accepted before them. The scoreboard checks that every
// result names the slot, tag and sector index of its job, the verdict and the slot
// contents. Phase 1 has no back-pressure; phase 2 repeats with back-pressure on the buffer
// grants and the results. With more than one solver the test also requires that sectors
// with errors overtook an earlier T_MAX sector (result before it) at least once per burst;
// the number of such overtakes is printed. Plusarg +bursts=<n> per phase (default 6).
class idn_codec_test_ooo extends idn_codec_test;
  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  task burst(inout int unsigned k);
    int unsigned deg;
    int unsigned roots;
    int unsigned tries;
    env.dec_random(CFG.T_MAX, CFG.T_MAX, 1'b0, k % CFG.NUM_TAGS, k % 32);
    k++;
    for (int unsigned i = 0; i < 2 * NL + 2; i++) begin
      case (i % 5)
        0: env.dec_random(CFG.T_MIN, CFG.T_MIN, 1'b0, k % CFG.NUM_TAGS, k % 32);
        1: env.dec_random(CFG.T_MIN, 1, 1'b0, k % CFG.NUM_TAGS, k % 32);
        2: env.dec_unc_roots(CFG.T_MIN, 1, k % CFG.NUM_TAGS, k % 32, deg, roots, tries);
        3: env.dec_random(CFG.T_MIN, 0, 1'b0, k % CFG.NUM_TAGS, k % 32);
        default: env.dec_random(CFG.T_MIN, CFG.T_MIN / 2, 1'b0, k % CFG.NUM_TAGS, k % 32);
      endcase
      k++;
    end
    begin
      int unsigned t;
      t = rand_t();
      env.dec_random(t, $urandom_range(t), 1'b0, k % CFG.NUM_TAGS, k % 32);
      k++;
    end
  endtask

  // Overtakes among the results from index first of the done list: a sector with errors at
  // t < T_MAX whose result came before that of a T_MAX sector accepted before it.
  function int unsigned overtakes(int unsigned first);
    int unsigned n;
    n = 0;
    for (int unsigned a = first; a < env.sb.done.size(); a++) begin
      idn_codec_job ja;
      ja = env.sb.done[a];
      if (ja.enc || ja.t != CFG.T_MAX) continue;
      for (int unsigned b = first; b < a; b++) begin
        idn_codec_job jb;
        jb = env.sb.done[b];
        if (!jb.enc && jb.t < CFG.T_MAX && jb.nerr > 0 && jb.t_accept > ja.t_accept) n++;
      end
    end
    return n;
  endfunction

  virtual task body();
    int unsigned nb;
    int unsigned k;
    int unsigned first;
    int unsigned n_ot  [2];
    if (!$value$plusargs("bursts=%d", nb)) nb = 6;
    k = 0;
    for (int unsigned ph = 0; ph < 2; ph++) begin
      if (ph == 0) env.pressure(100, 100, 0);
      else env.pressure(80, 60, 0);
      first = env.sb.done.size();
      for (int unsigned b = 0; b < nb; b++) burst(k);
      env.drain(400000, $sformatf("phase %0d bursts", ph + 1));
      n_ot[ph] = overtakes(first);
      $display("%s: phase %0d, %0d sectors, %0d overtakes of a T_MAX sector", name, ph + 1,
               env.sb.done.size() - first, n_ot[ph]);
      if (CFG.NUM_SOLVERS > 1 && n_ot[ph] < nb)
        env.sb.error($sformatf(
                     "phase %0d: %0d overtakes of a T_MAX sector, at least %0d expected",
                     ph + 1,
                     n_ot[ph],
                     nb
                     ));
    end
  endtask
endclass
