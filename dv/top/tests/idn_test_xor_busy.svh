// idn_test_xor_busy: the busy bit of XOR_CTX during sweeps (register chapter, XOR_CTX; XOR
// engine chapter, State and Sweeps). A sampler reads XOR_CTX of every context of the
// configuration back to back over APB for the whole test, with the core cycle of each read.
// Per context, one after the other: members programmed plainly; an accumulating read with
// clear (a clear sweep: 256 rows); the other members' accumulating reads (no sweep); a
// read-out with AXI writes slowed to 50 % ready (a read-out sweep of 512 words); unless
// +no_xprog=1, a parity program (its fill reads the context). Checks:
//   - busy is high only inside the window of a command that sweeps that context (from its
//     doorbell to its completion), never for another context or between the commands;
//   - each of those sweeps is seen busy at least once;
//   - the clear's busy samples span at most CW / 2 + 16 cycles (256 rows, the drain of
//     three cycles, the sampling);
//   - while a clear runs the context is not poisoned (the clear reset the flag at its
//     handshake); while a read-out or fill runs it reads idle with count zero (later
//     accumulates are held by the lock);
//   - the read-out equals the XOR of the programmed data bit for bit, the parity page is exact
//     (model), and at the end every context reads idle, not busy, count zero.
class idn_test_xor_busy extends idn_test_xor_base;
  localparam int unsigned BLK = 100;
  localparam int unsigned CW = 512;  // words per context (XOR engine chapter, Contexts)
  typedef struct {
    longint      cyc;
    int unsigned ctx;
    logic [31:0] v;
  } smp_t;
  typedef struct {
    int unsigned ctx;
    int unsigned kind;  // 0 clear, 1 read-out, 2 parity fill
    longint      lo;
    longint      hi;
  } win_t;
  smp_t smp[$];
  win_t win[$];
  bit sampling;
  int unsigned n;
  int unsigned n_busy_smp;
  longint max_clear_span;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.w_ready_pct = 50;
    env.set_watchdog(4_000_000);
  endfunction

  task sampler();
    while (sampling) begin
      for (int c = 0; c < NCTX; c++) begin
        smp_t s;
        rd_ctx(c, s.v);
        s.cyc = env.evif.ccyc;
        s.ctx = c;
        smp.push_back(s);
        // One host cycle between reads, so the firmware's register accesses get the port.
        @(negedge env.evif.clk_host);
      end
    end
  endtask

  // One command that sweeps context c: its window from the doorbell to its completion.
  task run_sweep(idn_cmd cmd, int unsigned c, int unsigned kind);
    win_t w;
    w.ctx  = c;
    w.kind = kind;
    w.lo   = env.evif.ccyc;
    do_cmd(cmd, c % 3);
    w.hi = env.evif.ccyc;
    win.push_back(w);
  endtask

  task one_ctx(int unsigned c);
    int unsigned dies[$];
    idn_cmd pr[$], q[$];
    idn_cmd ro, pp;
    byte unsigned x[];
    stripe_dies(n, c, dies);
    for (int k = 0; k < n - 1; k++) begin
      pr.push_back(mk(IDN_OPC_PROGRAM, dies[k], PLANES_ALL, BLK, c, '0, t));
      env.fw.submit(pr[k], 3);
    end
    env.fw.wait_idle();
    run_sweep(mk_xr(dies[0], BLK, c, c, IDN_XOP_ACC, 1), c, 0);
    for (int k = 1; k < n - 1; k++) q.push_back(mk_xr(dies[k], BLK, c, c, IDN_XOP_ACC, 0));
    submit_batch(q, c % 3);
    env.fw.wait_idle();
    ro = mk_ro(c);
    run_sweep(ro, c, 1);
    xor_of(pr, x);
    cmp_host(ro, x, $sformatf("read-out of context %0d", c));
    n_ro_checked++;
    if (!no_xprog) begin
      pp = mk_xp(dies[n-1], BLK, 8 + c, c, IDN_XOP_ONLY, 0);
      run_sweep(pp, c, 2);
      if (!same(x, pp.wdata))
        idn_env_log::err("xor", $sformatf("model: parity of context %0d is not the XOR", c));
    end
    env.wait_core(500);
  endtask

  function void analyse();
    int unsigned seen[$];
    string kname[3] = '{"clear", "read-out", "parity fill"};
    foreach (win[i]) seen.push_back(0);
    foreach (smp[j]) begin
      smp_t s = smp[j];
      int   wi = -1;
      if (!s.v[2]) continue;
      n_busy_smp++;
      foreach (win[i]) if (win[i].ctx == s.ctx && s.cyc >= win[i].lo && s.cyc <= win[i].hi) wi = i;
      if (wi < 0) begin
        idn_env_log::err(
            "xor", $sformatf(
            "XOR_CTX[%0d] reads %08h busy at cycle %0d, outside any sweep of it", s.ctx, s.v, s.cyc
            ));
        continue;
      end
      seen[wi]++;
      if (win[wi].kind == 0 && s.v[1:0] == 2'(idn_xor_model::ST_POISONED))
        idn_env_log::err(
            "xor", $sformatf(
            "XOR_CTX[%0d] reads %08h at cycle %0d: poisoned during its clear", s.ctx, s.v, s.cyc));
      if (win[wi].kind != 0 && (s.v[1:0] != 2'(idn_xor_model::ST_IDLE) || s.v[24:16] != 0))
        idn_env_log::err("xor", $sformatf(
                         "XOR_CTX[%0d] reads %08h at cycle %0d: not idle during its %s",
                         s.ctx,
                         s.v,
                         s.cyc,
                         kname[win[wi].kind]
                         ));
    end
    foreach (win[i]) begin
      longint first = -1, last = -1;
      if (seen[i] == 0) begin
        idn_env_log::err("xor", $sformatf(
                         "context %0d: the %s (cycles %0d to %0d) never read busy",
                         win[i].ctx,
                         kname[win[i].kind],
                         win[i].lo,
                         win[i].hi
                         ));
        continue;
      end
      foreach (smp[j])
      if (smp[j].ctx == win[i].ctx && smp[j].v[2] && smp[j].cyc >= win[i].lo &&
          smp[j].cyc <= win[i].hi) begin
        if (first < 0) first = smp[j].cyc;
        last = smp[j].cyc;
      end
      idn_env_log::info("xor", $sformatf(
                        "context %0d %s: %0d busy samples over %0d cycles",
                        win[i].ctx,
                        kname[win[i].kind],
                        seen[i],
                        last - first
                        ));
      if (win[i].kind == 0) begin
        if (last - first > max_clear_span) max_clear_span = last - first;
        if (last - first > CW / 2 + 16)
          idn_env_log::err("xor", $sformatf(
                           "context %0d: clear busy over %0d cycles, at most %0d expected",
                           win[i].ctx,
                           last - first,
                           CW / 2 + 16
                           ));
      end
    end
  endfunction

  task body();
    n = stripe_n();
    fast_nand();
    xor_irq_on();
    sampling = 1;
    fork
      sampler();
    join_none
    for (int c = 0; c < NCTX; c++) one_ctx(c);
    sampling = 0;
    env.wait_core(200);
    analyse();
    chk_ctx_all("at the end");
    $display("IDN-MEASURE xor_busy: %0d XOR_CTX samples, %0d busy, %0d sweeps, %s %0d cycles",
             smp.size(), n_busy_smp, win.size(), "longest clear busy span", max_clear_span);
    report();
  endtask
endclass
