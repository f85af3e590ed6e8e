// idn_codec_test_tput: lane throughput on back-to-back sectors, no back-pressure. Datacenter:
// t = 40 with 20 errors per sector (the specification's acceptance conditions); boot: t = 8
// with 4 errors (one 16-bit lane); plusargs +t and +nerr override both. The first sectors
// (up to the buffer size) are queued before the first is offered, the others as soon as a
// result frees a slot (preparing a sector takes no simulated time), spread over every
// channel port, so the jobs arrive back-to-back for the whole run. A back half slower than the lanes stalls the lanes' reads
// only once the queues between them are full, which this run need not reach: the result
// rate below shows it anyway.
// Figures, with B = ceil(n'/p) p bits per sector (the stored stream with its leading pad
// bits, as the lane consumes it):
//   read rate of lane l = (N_l - 1) B / (cycles from the response of the last area word of
//     the lane's first sector to that of its last sector), N_l sectors read by the lane;
//   result rate per lane = B / (NUM_LANES x the least-squares slope of the result valid
//     cycles of all sectors against their order of completion), so that the latency
//     variation between sectors averages out while a back half slower than the lanes
//     shows as a growing lag.
// The test's figure is the smallest of the lanes' read rates and the result rate, in bits
// per cycle per lane, compared with the target LANE_W (64 datacenter, 16 boot) at the
// printed resolution of 0.01.
class idn_codec_test_tput extends idn_codec_test;
  localparam int unsigned SECTORS_PER_LANE = 40;

  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned t;
    int unsigned nerr;
    int unsigned nsec;
    longint bits_per_sector;
    real worst;
    real rate_rd;
    real rate_res;
    idn_ref_pkg::idn_ref_bch code;
    if (CFG.T_MAX >= 40) begin
      t = 40;
      nerr = 20;
    end else begin
      t = CFG.T_MAX;
      nerr = CFG.T_MAX / 2;
    end
    // +t and +nerr select other conditions (datacenter_2k: t = 72 with 40 errors, the
    // specification's cache-read condition of that configuration)
    if ($value$plusargs("t=%d", t) && (t < CFG.T_MIN || t > CFG.T_MAX))
      $fatal(1, "throughput: t = %0d outside %0d .. %0d", t, CFG.T_MIN, CFG.T_MAX);
    if ($value$plusargs("nerr=%d", nerr) && nerr > t)
      $fatal(1, "throughput: %0d errors above t = %0d", nerr, t);
    if (!$value$plusargs("nsec=%d", nsec)) nsec = SECTORS_PER_LANE * CFG.NUM_LANES;
    code = env.sec.code(t);
    bits_per_sector = longint'((code.n_st + CFG.LANE_W - 1) / CFG.LANE_W) * CFG.LANE_W;
    env.pressure(100, 100, 0);
    // queue the first sectors before the first is offered, the rest as slots free up
    foreach (env.dec_drv[c]) env.dec_drv[c].gap_pct = 100;
    for (int unsigned k = 0; k < nsec; k++) begin
      if (k == CFG.BUF_SECTORS) foreach (env.dec_drv[c]) env.dec_drv[c].gap_pct = 0;
      env.dec_random(t, nerr, 1'b0, k % CFG.NUM_TAGS, 0);
    end
    foreach (env.dec_drv[c]) env.dec_drv[c].gap_pct = 0;
    env.drain(1000000, "throughput");
    worst = 1.0e9;
    for (int p = 0; p < NL; p++) begin
      int unsigned n;
      n = env.bufm.sector_end[p].size();
      if (n < 3) begin
        env.sb.error($sformatf("throughput: lane %0d read %0d sectors", p, n));
        continue;
      end
      rate_rd = real'(bits_per_sector * (n - 1)) /
          real'(env.bufm.sector_end[p][n-1] - env.bufm.sector_end[p][0]);
      $display("%s: lane %0d: %0d sectors, read rate %.3f bits per cycle", name, p, n, rate_rd);
      if (rate_rd < worst) worst = rate_rd;
    end
    // least-squares slope of the result cycles over the completion order
    begin
      real n;
      real sk;
      real st;
      real skk;
      real skt;
      real slope;
      n   = 0.0;
      sk  = 0.0;
      st  = 0.0;
      skk = 0.0;
      skt = 0.0;
      foreach (env.sb.done[i]) begin
        real k;
        real tr;
        k  = real'(i);
        tr = real'(env.sb.done[i].t_res - env.sb.done[0].t_res);
        n += 1.0;
        sk += k;
        st += tr;
        skk += k * k;
        skt += k * tr;
      end
      if (n < 3.0) begin
        env.sb.error("throughput: fewer than three results");
        rate_res = 0.0;
      end else begin
        slope = (n * skt - sk * st) / (n * skk - sk * sk);
        rate_res = real'(bits_per_sector) / (slope * real'(NL));
      end
      $display("%s: %0d results, one per %.3f cycles: result rate %.3f bits per cycle per lane",
               name, env.sb.done.size(), slope, rate_res);
    end
    if (rate_res < worst) worst = rate_res;
    $display("IDN-MEAS %s throughput t=%0d, %0d errors, %0d sectors: %.2f %s (target %0d)", name,
             t, nerr, nsec, worst, "bits per cycle per lane", CFG.LANE_W);
    // compared at the printed resolution
    if ($rtoi(worst * 100.0 + 0.5) < 100 * CFG.LANE_W)
      miss($sformatf("throughput %.2f bits per cycle per lane, target %0d", worst, CFG.LANE_W));
  endtask
endclass
