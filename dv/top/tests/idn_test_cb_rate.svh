// idn_test_cb_rate: the copyback rate (copyback chapter, Throughput and the copyback rate;
// printed, not checked: the requirements give no copyback figure). Eight two-plane
// full-page copybacks per source die at t = 40 (boot: T_MAX), from each die of channel 2k to
// the same die of channel 2k + 1 (datacenter four pairs, 16 source dies, PROG_QUOTA 352;
// boot one pair, two source dies, the reset quota), tR 4,000 and tPROG 12,000, all posted at
// the start (the sources programmed before with short die times). The window starts when
// every source die has had its first copyback completed and ends at the last completion
// (completion times as the firmware model reaped them). Printed: copybacks in the window,
// window cycles, copybacks per 100,000 cycles, bytes of sector data per cycle and the bus
// bound (per pair 4 * S / A(t) bytes per cycle: 14.87 datacenter, 3.84 boot). Every
// completion and every destination page on the die is checked; the last destination page
// of each die is read back.
class idn_test_cb_rate extends idn_test_cb_base;
  localparam int unsigned NCB = 8;  // copybacks per source die
  localparam int unsigned SBLK = 500;  // source block
  localparam int unsigned DBLK = 501;  // destination block

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(100);
    env.set_watchdog(40_000_000);
  endfunction

  task body();
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    int unsigned npair = NUM_CH / 2;
    idn_cmd cbs[$], p;
    int unsigned src[$];
    longint first_done[int];
    longint w0 = 0, w1 = 0;
    int unsigned n_in = 0;
    real rate, bpc, bound;
    if (npair == 0) begin
      idn_env_log::err("test", "one channel: no channel pair");
      return;
    end
    for (int k = 0; k < npair; k++) for (int d = 0; d < DPC; d++) src.push_back(2 * k * DPC + d);
    // The sources, programmed with short die times.
    fast_nand();
    foreach (src[i])
      for (int g = 0; g < NCB; g++) begin
        p = mk(IDN_OPC_PROGRAM, src[i], planes2, SBLK, g, '0, t);
        env.fw.submit(p, i % 4);
      end
    env.fw.wait_idle(4_000_000);
    fast_nand(4000, 12000, 8000);
    if (CFG.T_MAX >= 72) begin
      env.regs.write(idn_reg_model::PROG_QUOTA, 352);
      env.sync_ctl();
    end
    // All copybacks posted at the start, die-major per ring so that every die gets work at
    // once.
    for (int g = 0; g < NCB; g++)
      foreach (src[i]) begin
        idn_cmd cb = mk_cb(src[i], planes2, SBLK, g, '0, t, src[i] + DPC, DBLK, g, t);
        env.fw.submit(cb, i % 4, -1, 0);
        cbs.push_back(cb);
      end
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    env.fw.wait_idle(20_000_000);
    foreach (cbs[i]) begin
      req_status(cbs[i], IDN_ST_OK, "copyback of the stream");
      if (!first_done.exists(cbs[i].die) || cbs[i].cpl_cyc < first_done[cbs[i].die])
        first_done[cbs[i].die] = cbs[i].cpl_cyc;
      if (cbs[i].cpl_cyc > w1) w1 = cbs[i].cpl_cyc;
    end
    foreach (first_done[d]) if (first_done[d] > w0) w0 = first_done[d];
    foreach (cbs[i]) if (cbs[i].cpl_cyc > w0) n_in++;
    bound = real'(npair) * 4.0 * real'(S) / real'(idn_area_bytes(CFG, t));
    if (w1 <= w0 || n_in == 0) begin
      idn_env_log::err("test", $sformatf("empty window %0d..%0d", w0, w1));
    end else begin
      rate = real'(n_in) * 100000.0 / real'(w1 - w0);
      bpc  = real'(n_in) * real'(cbs[0].nsect() * S) / real'(w1 - w0);
      $display("IDN-MEASURE cb_rate %s: %0d copybacks in the window of %0d cycles", env.test_name,
               n_in, w1 - w0);
      $display("IDN-MEASURE cb_rate %s: %0.2f copybacks per 100,000 cycles, %0.2f %s",
               env.test_name, rate, bpc,
               $sformatf("bytes of sector data per cycle, bus bound %0.2f (printed, not checked)",
                         bound));
    end
    foreach (src[i]) begin
      idn_cmd r = mk(IDN_OPC_READ, src[i] + DPC, planes2, DBLK, NCB - 1, '0, t);
      do_cmd(r, i % 4);
    end
    chk_free("after the copyback stream");
  endtask
endclass
