// idn_test_codec_tput: the codec's decode throughput inside idn_top, with all channels, the
// DMA and the correction write-back competing for the buffer banks. t = 40 (T_MAX when
// smaller), 20 errors per sector (t/2), two-plane reads of PAGES pages on every die, short
// tR, fixed AXI latency. Figure, per lane l (unit probe on the lane's job queue and unit
// stream): U_l LANE_W-bit decode units taken (the stored codeword with its leading pad, as
// the lane consumes it) times LANE_W, divided by C_l, the cycles in which lane l holds a
// decode job queued or streaming, counted from the first unit after the lane last ran out of
// jobs; so every stall of a lane that has work (bank grants against the channels, the DMA
// and the write-back, read-ahead, gaps between queued jobs) counts, while the time a lane
// has no job (the NAND side has not delivered one) and the fixed latency from a job reaching
// an idle lane to its first unit do not. The test's figure is the smallest lane rate; target
// (requirements): 64 bits per cycle per lane at t = 40 with 20 errors, compared unrounded
// (a lane that lost one cycle fails). Printed beside it, not checked: the delivered rate,
// all decoded bits (8 A(t) per sector) over the cycles from the first decode job to the
// last sector result, which the NAND side also bounds. Only the datacenter
// configuration has the target; on boot the figures are printed against the lane width.
class idn_test_codec_tput extends idn_test_base;
  localparam int unsigned PAGES = 2;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;
    env.cfg.sq_log2   = 7;
    env.set_watchdog(4_000_000);
  endfunction

  task body();
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    int unsigned nerr = t / 2;
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    int unsigned bits = 8 * idn_area_bytes(CFG, t);
    longint j0, r1;
    int unsigned nres;
    real fig, dlv, target;
    idn_cmd c;
    fast_nand(1500, 1500, 4000);
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_PROGRAM, d, planes, 45, pg, '0, t);
        env.fw.submit(c, d % 4);
      end
    env.fw.wait_idle(3_000_000);
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++)
        for (int b = 0; b < 32; b++)
          if (full_mask(planes) [b])
            env.refm.inject_errors(d, b / IDN_SPP_MAX, 45, pg, b % IDN_SPP_MAX, nerr, t);
    idn_unit_probe::sres.delete();
    idn_unit_probe::djob.delete();
    idn_unit_probe::lane_clear();
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_READ, d, planes, 45, pg, '0, t);
        env.fw.submit(c, d % 4, -1, 0);
      end
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    env.fw.wait_idle(3_000_000);
    nres = idn_unit_probe::sres.size();
    if (nres == 0 || idn_unit_probe::djob.size() == 0) begin
      idn_env_log::err("test", "no decode job or sector result observed");
      return;
    end
    target = (CFG.T_MAX >= 40) ? 64.0 : real'(CFG.LANE_W);
    fig = 1.0e9;
    for (int l = 0; l < CFG.NUM_LANES; l++) begin
      real r;
      if (idn_unit_probe::lane_cyc[l] == 0) begin
        idn_env_log::err("test", $sformatf("lane %0d decoded nothing", l));
        continue;
      end
      r = real'(idn_unit_probe::lane_units[l] * CFG.LANE_W) / real'(idn_unit_probe::lane_cyc[l]);
      $display("IDN-MEASURE codec_tput lane %0d: %0d units in %0d cycles with work = %0.2f %s", l,
               idn_unit_probe::lane_units[l], idn_unit_probe::lane_cyc[l], r, "bits/cycle");
      if (r < fig) fig = r;
    end
    j0  = idn_unit_probe::djob[0].cyc;
    r1  = idn_unit_probe::sres[$].cyc;
    dlv = real'(nres) * real'(bits) / real'(r1 - j0) / real'(CFG.NUM_LANES);
    $display("IDN-MEASURE codec_tput delivered: %s",
             $sformatf("%0d sectors of %0d bits in %0d core cycles on %0d lanes = %0.1f %s", nres,
                       bits, r1 - j0, CFG.NUM_LANES, dlv, "bits/cycle/lane (not checked)"));
    $display("IDN-MEASURE codec_tput: worst lane %0.2f bits/cycle while it has work %s", fig,
             $sformatf("(t=%0d, %0d errors; target >= %0.1f)", t, nerr, target));
    if (CFG.T_MAX >= 40 && fig < target)
      idn_env_log::err("test", $sformatf(
                       "codec throughput %0.2f bits/cycle/lane below %0.1f", fig, target));
  endtask
endclass
