// idn_test_cb_prog_mix: what copybacks cost the programs of their dies (copyback chapter,
// Throughput and the copyback rate). The program acceptance setup (idn_test_acc_prog:
// datacenter, t = 40, sequential two-plane programs of PAGES pages on every die, tPROG
// 12,000, tR 4,000, PROG_QUOTA at the buffer less one two-plane read, no back-pressure) with
// copybacks mixed into the stream: after page k of die d's programs (k = 1, 4, 7, 10), a
// two-plane copyback from die d (a page programmed before the run) to the same die of the
// next channel, so every die has copybacks at the head of its program order as source and
// as destination. A copyback moves no AXI data, so the AXI read bytes are the programs'.
// Printed, not checked (the requirements' 24 bytes per cycle is for programs alone): the
// programs' bytes per cycle over the whole run (first doorbell to the last program data beat
// read from AXI) and over the steady window (from the last completion of page 0), beside the
// acceptance figure, and the copybacks completed. Every completion and page is checked by the
// scoreboard.
class idn_test_cb_prog_mix extends idn_test_cb_base;
  localparam int unsigned PAGES = 12;
  localparam real TARGET = 24.0;  // program acceptance (programs alone)
  localparam int unsigned SAMPLE = 16;
  localparam int unsigned PBLK = 60;  // program block
  localparam int unsigned SBLK = 70;  // copyback source block
  localparam int unsigned DBLK = 80;  // copyback destination block

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.sq_log2 = 7;
    env.set_watchdog(8_000_000);
  endfunction

  task body();
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    int unsigned quota = CFG.BUF_SECTORS - CFG.PLANES * SPP;
    int unsigned n_cb = 0;
    idn_cmd c;
    idn_cmd pg0[$];
    idn_cmd pre[$];
    idn_cmd rest[$];
    idn_cmd cbs[$];
    longint t0, b0, ts, bs, tl, bl;
    bit done;
    real fig, fig_st;
    if (NUM_CH < 2) begin
      idn_env_log::err("test", "one channel: no destination on another channel");
      return;
    end
    env.regs.write(idn_reg_model::PROG_QUOTA, 32'(quota));
    // Copyback sources, programmed with short die times before the run.
    fast_nand();
    for (int d = 0; d < NUM_DIES; d++)
      env.fw.submit(mk(IDN_OPC_PROGRAM, d, planes2, SBLK, 0, '0, t), d % 4);
    env.fw.wait_idle(4_000_000);
    fast_nand(4000, 12000, 4000);
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_PROGRAM, d, planes2, PBLK, pg, '0, t);
        if (pg == 0) pg0.push_back(c);
        if (pre.size() < CFG.NUM_TAGS) pre.push_back(c);
        else rest.push_back(c);
        if (pg % 3 == 1) begin
          // To the same die of the next channel: on the ring of both dies' programs.
          c = mk_cb(d, planes2, SBLK, 0, '0, t, (d + DPC) % NUM_DIES, DBLK, pg, t);
          cbs.push_back(c);
          if (pre.size() < CFG.NUM_TAGS) pre.push_back(c);
          else rest.push_back(c);
        end
      end
    foreach (pre[i]) env.fw.submit(pre[i], pre[i].die % 4, -1, 0);
    b0   = env.mem.n_rd_bytes;
    t0   = env.evif.ccyc;
    ts   = 0;
    bs   = 0;
    tl   = t0;
    bl   = b0;
    done = 0;
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    fork
      begin
        foreach (rest[i]) env.fw.submit(rest[i], rest[i].die % 4);
        env.fw.wait_idle(8_000_000);
      end
      while (!done) begin
        bit all0 = 1;
        env.wait_core(SAMPLE);
        if (ts == 0) begin
          foreach (pg0[i]) if (!pg0[i].done) all0 = 0;
          if (all0) begin
            ts = env.evif.ccyc;
            bs = env.mem.n_rd_bytes;
          end
        end
        if (env.mem.n_rd_bytes != bl) begin
          bl = env.mem.n_rd_bytes;
          tl = env.evif.ccyc;
        end
      end
    join_any
    done = 1;
    foreach (cbs[i]) if (cbs[i].done && cbs[i].cpl[1] == IDN_ST_OK) n_cb++;
    if (tl <= t0 || ts == 0 || tl <= ts) begin
      idn_env_log::err("test", "no program data read from AXI, or no steady window");
      return;
    end
    fig    = real'(bl - b0) / real'(tl - t0);
    fig_st = real'(bl - bs) / real'(tl - ts);
    $display("%s", $sformatf("IDN-MEASURE cb_prog_mix: %0d programs and %0d copybacks (%0d OK)",
                             PAGES * NUM_DIES, cbs.size(), n_cb));
    $display("%s", $sformatf("IDN-MEASURE cb_prog_mix programs whole run: %0d bytes in %0d %s",
                             bl - b0, tl - t0,
                             $sformatf("core cycles = %0.2f bytes/cycle (programs alone: >= %0.1f)",
                                       fig, TARGET)));
    $display("%s", $sformatf("IDN-MEASURE cb_prog_mix programs steady: %0d bytes in %0d %s",
                             bl - bs, tl - ts,
                             $sformatf("core cycles = %0.2f bytes/cycle (programs alone: >= %0.1f)",
                                       fig_st, TARGET)));
    if (n_cb != cbs.size())
      idn_env_log::err("test", $sformatf("%0d of %0d copybacks OK", n_cb, cbs.size()));
  endtask
endclass
