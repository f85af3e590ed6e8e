// idn_codec_test_latency: the codec latency figures, one sector alone in the codec, no
// back-pressure. Latency = cycles from the cycle in which the last buffer read response of
// the sector is valid on its lane port (the last codeword beat delivered to the lane) to
// the first cycle of its sector result valid. (a) t = T_MAX with T_MAX errors: every such
// galois case and a few random sectors; (b) a clean sector at every t of the vectors.
// Targets (specification's acceptance measurements): datacenter (a) at most 400 cycles,
// (b) at most 24; datacenter_2k (2 KiB over GF(2^15)) (a) at most 560, (b) at most 24.
// Printed in every configuration, checked in those two (boot figures are printed only).
class idn_codec_test_latency extends idn_codec_test;
  localparam int unsigned TARGET_TMAX = (CFG.GF_M == 15) ? 560 : 400;
  localparam int unsigned TARGET_CLEAN = 24;
  localparam int unsigned RANDOM_TMAX = 4;

  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  // Measures the job just queued, alone in the codec
  task measure(output longint lat);
    idn_codec_job j;
    int unsigned  ndone;
    ndone = env.sb.done.size();
    env.drain(20000, "latency sector");
    lat = -1;
    if (env.sb.done.size() != ndone + 1) return;
    j = env.sb.done[$];
    if (j.t_last_rd < 0) begin
      env.sb.error("latency: no lane read of the sector");
      return;
    end
    lat = j.t_res - j.t_last_rd;
  endtask

  virtual task body();
    int unsigned tv[$];
    idn_ref_pkg::idn_ref_case cs[$];
    longint lat;
    longint worst_tmax;
    longint worst_clean;
    bit dc;
    string note;
    dc = (CFG.GF_M == 14 && CFG.NUM_LANES == 4) || (CFG.GF_M == 15 && CFG.NUM_LANES == 8);
    env.pressure(100, 100, 0);
    t_list(tv);
    worst_tmax  = -1;
    worst_clean = -1;
    foreach (tv[i]) begin
      cases(tv[i], cs);
      foreach (cs[k]) begin
        if (cs[k].nerr == 0) begin
          env.dec_case(cs[k], 1, 0);
          measure(lat);
          $display("%s: clean sector t = %0d (case %0d): %0d cycles", name, tv[i], cs[k].id, lat);
          if (lat > worst_clean) worst_clean = lat;
        end else if (tv[i] == CFG.T_MAX && cs[k].nerr == CFG.T_MAX) begin
          env.dec_case(cs[k], 1, 0);
          measure(lat);
          $display("%s: t = %0d with %0d errors (case %0d): %0d cycles", name, tv[i], cs[k].nerr,
                   cs[k].id, lat);
          if (lat > worst_tmax) worst_tmax = lat;
        end
      end
    end
    for (int unsigned r = 0; r < RANDOM_TMAX; r++) begin
      env.dec_random(CFG.T_MAX, CFG.T_MAX, 1'b0, 2, r);
      measure(lat);
      $display("%s: t = %0d with %0d errors (random): %0d cycles", name, CFG.T_MAX, CFG.T_MAX, lat);
      if (lat > worst_tmax) worst_tmax = lat;
    end
    if (dc) note = "";
    else note = ", checked datacenter and datacenter_2k only";
    $display("IDN-MEAS %s latency t=%0d with %0d errors: %0d cycles max (target %0d%s)", name,
             CFG.T_MAX, CFG.T_MAX, worst_tmax, TARGET_TMAX, note);
    $display("IDN-MEAS %s latency clean sector: %0d cycles max (target %0d%s)", name, worst_clean,
             TARGET_CLEAN, note);
    if (worst_tmax < 0 || worst_clean < 0) env.sb.error("latency not measured");
    if (dc && worst_tmax > TARGET_TMAX)
      miss($sformatf("t=%0d latency %0d cycles, target %0d", CFG.T_MAX, worst_tmax, TARGET_TMAX));
    if (dc && worst_clean > TARGET_CLEAN)
      miss($sformatf("clean latency %0d cycles, target %0d", worst_clean, TARGET_CLEAN));
  endtask
endclass
