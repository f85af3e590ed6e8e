// idn_test_abort_hole: an aborted read's drop descriptors while the channel's decode jobs
// queue up (sequencer chapter, Abort by tag: the plane's remaining sectors each go to the
// PHY adapter as a drop descriptor, so that its slot gets a dropped decode job; every
// selected sector of the read has exactly one decode job and one sector result). Channel
// 0: die 0 reads whole pages of one plane (NRD reads queued, t errors in every sector, host
// writes slowed to +wr_pct percent ready) while the first die of every other channel reads
// too, so the codec's lanes are shared and channel 0's decode jobs queue up in its PHY
// adapter; die 1 gets a two-plane read with holes in its mask (sect_mask 00020008h) and
// then a program. The read of die 1 is aborted DLY cycles after its 30h, in its tR; the
// rounds sweep DLY (+dly0, +dly_step, +nround).
// Per round: ABORTED for the read of die 1, every other command completes with its data
// (scoreboard), one decode job and one sector result per selected sector of the aborted
// read (unit probe), every buffer slot free again (free-count probe); no assertion fires.
class idn_test_abort_hole extends idn_test_abort_mid;
  localparam logic [31:0] HOLE_MASK = 32'h0002_0008;
  localparam logic [7:0] OP_READ2 = 8'h30;
  localparam int unsigned NRD = 3;
  int unsigned t;
  int unsigned wr_pct;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.set_watchdog(3_000_000);
  endfunction

  task round(int unsigned k, int unsigned dly);
    idn_nand_pkg::idn_nand_die x1 = env.refm.die[1];
    idn_cmd r0[NRD], r1, q, ro[NUM_CH];
    longint t0, t30;
    int unsigned nj, nr;
    t0 = env.evif.ccyc;
    // Slow host writes: the codec's results wait for the DMA, so decode jobs queue up in the
    // PHY adapter while die 0's sectors land.
    env.cfg.aw_ready_pct = wr_pct;
    env.cfg.w_ready_pct = wr_pct;
    foreach (r0[j]) begin
      r0[j] = mk(IDN_OPC_READ, 0, 2'b01, 70 + j, 0, '0, t);
      env.fw.submit(r0[j], 0);
    end
    // The other channels read at the same time: the codec's lanes serve them too, so channel
    // 0's decode jobs wait in its PHY adapter.
    for (int c = 1; c < NUM_CH; c++) begin
      ro[c] = mk(IDN_OPC_READ, c * DPC, 2'b01, 70, 0, '0, t);
      env.fw.submit(ro[c], 3);
    end
    r1 = mk(IDN_OPC_READ, 1, 2'b11, 74, 0, HOLE_MASK, t);
    env.fw.submit(r1, 1);
    expect_aborted(r1);
    q = mk(IDN_OPC_PROGRAM, 1, 2'b01, 80 + k, 0, '0, t);
    env.fw.submit(q, 2);
    idn_nand_ops::wait_op(env, x1, OP_READ2, t0, 200000, t30);
    if (t30 < 0) idn_env_log::err("test", "no read confirm on die 1");
    else begin
      while (env.evif.ccyc < t30 + dly) @(negedge env.evif.clk_core);
      env.fw.abort(r1.tag);
    end
    wait_done(r1, 300000);
    env.cfg.aw_ready_pct = 100;
    env.cfg.w_ready_pct  = 100;
    foreach (r0[j]) wait_done(r0[j], 300000);
    for (int c = 1; c < NUM_CH; c++) wait_done(ro[c], 300000);
    wait_done(q, 300000);
    nj = idn_unit_probe::n_djob(r1.tag, r1.submit_cyc);
    nr = nres(r1);
    idn_env_log::info("test", $sformatf(
                      "round %0d: 30h of die 1 at %0d, abort %0d cycles later, %0d %s, %0d results",
                      k,
                      t30,
                      dly,
                      nj,
                      "decode jobs",
                      nr
                      ));
    if (nj != 2 || nr != 2)
      idn_env_log::err("test", $sformatf(
                       "round %0d: aborted read: %0d decode jobs, %0d sector results, %s",
                       k,
                       nj,
                       nr,
                       "one of each per selected sector (2)"
                       ));
    chk_free($sformatf("round %0d", k));
  endtask

  task body();
    idn_cmd p;
    int unsigned dly0, dstep, nround;
    t = CFG.T_MAX;
    if (!$value$plusargs("dly0=%d", dly0)) dly0 = 150;
    if (!$value$plusargs("dly_step=%d", dstep)) dstep = 100;
    if (!$value$plusargs("nround=%d", nround)) nround = 8;
    if (!$value$plusargs("wr_pct=%d", wr_pct)) wr_pct = 10;
    fast_nand(1000, 2000, 4000);
    for (int b = 0; b < NRD; b++) begin
      p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 70 + b, 0, '0, t);
      do_cmd(p, 0);
      for (int s = 0; s < int'(SPP); s++) env.refm.inject_errors(0, 0, 70 + b, 0, s, t, t);
    end
    for (int c = 1; c < NUM_CH; c++) begin
      p = mk(IDN_OPC_PROGRAM, c * DPC, 2'b01, 70, 0, '0, t);
      do_cmd(p, 0);
      for (int s = 0; s < int'(SPP); s++) env.refm.inject_errors(c * DPC, 0, 70, 0, s, t, t);
    end
    p = mk(IDN_OPC_PROGRAM, 1, 2'b11, 74, 0, '0, t);
    do_cmd(p, 0);
    for (int k = 0; k < int'(nround); k++) round(k, dly0 + k * dstep);
  endtask
endclass
