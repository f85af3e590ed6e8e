// dma_test_cb: the copyback test of the DMA bench (dma_cb), included in dma_test.
// Function: copyback chapter, DMA. A re-encode fetch (reenc) issues no AXI read and looks
//   up no scatter list; each selected sector gets one encode job with the fetch's t and
//   address tag (idn_make_atag of the fetch's die, block, page and dense sector) and no
//   buffer write; prog_ready and PROG_READY come after the last enc_done; nothing is freed
//   (the destination channel frees the chain). A discard fetch (reenc and discard) takes no
//   sector, frees the whole chain with prog = 1 from its head, then answers DRAINED and
//   prog_ready with err. An abort during the re-encode: no encode job presented after it,
//   the chain freed once every queued job is done, DRAINED and prog_ready with err. A fetch
//   of a tag aborted before it was presented starts in error. The scoreboard checks each
//   rule at every handshake; this task adds the counts and the order of the encode jobs.
//   Phases: directed shapes, discards, aborts during the re-encode (slow codec), an abort
//   before the fetch, a random mix with host programs, deliveries and aborts, and a reset
//   under that traffic followed by clean traffic, all with back-pressure on every port.
// Latency, handshakes: the test's watchdog (wait_all) and the top's.
task run_cb();
  int idx;
  int ids[$];
  int n_rd0;
  int n_sgl0;
  int n_enc0;
  idn_smask_t m;
  idn_smask_t full;
  full = '0;
  for (int p = 0; p < CFG.PLANES; p++) for (int i = 0; i < SPP; i++) full[p*IDN_SPP_MAX+i] = 1'b1;
  env.set_bp(30, 30);
  // Phase 1: re-encode fetches: the full two-plane page at T_MAX, one sector at T_MIN, the
  // last sector of plane 1, and random masks and t.
  n_rd0  = sb.n_rd_req;
  n_sgl0 = env.sgl.n_req;
  n_enc0 = sb.n_reenc_jobs;
  ids.delete();
  new_cb(1'b0, CFG.T_MAX, full, idx);
  ids.push_back(idx);
  m = '0;
  m[0] = 1'b1;
  new_cb(1'b0, CFG.T_MIN, m, idx);
  ids.push_back(idx);
  m = '0;
  m[(CFG.PLANES-1)*IDN_SPP_MAX+SPP-1] = 1'b1;
  new_cb(1'b0, rand_t(), m, idx);
  ids.push_back(idx);
  for (int i = 0; i < 5; i++) begin
    int unsigned t;
    t = rand_t();
    new_cb(1'b0, t, rand_mask(1'b0, t), idx);
    ids.push_back(idx);
  end
  wait_all();
  cb_check_ready(ids, n_enc0);
  if (sb.n_rd_req != n_rd0) begin
    sb.fail($sformatf("%0d AXI read requests for re-encode fetches", sb.n_rd_req - n_rd0));
  end
  if (env.sgl.n_req != n_sgl0) begin
    sb.fail($sformatf("%0d scatter-list lookups for re-encode fetches", env.sgl.n_req - n_sgl0));
  end
  // Phase 2: discard fetches, among them a full page and a single sector.
  n_enc0 = sb.n_enc;
  ids.delete();
  new_cb(1'b1, CFG.T_MAX, full, idx);
  ids.push_back(idx);
  m = '0;
  m[0] = 1'b1;
  new_cb(1'b1, rand_t(), m, idx);
  ids.push_back(idx);
  for (int i = 0; i < 3; i++) begin
    int unsigned t;
    t = rand_t();
    new_cb(1'b1, t, rand_mask(1'b0, t), idx);
    ids.push_back(idx);
  end
  wait_all();
  cb_check_err(ids, "discard fetch");
  if (sb.n_enc != n_enc0) sb.fail($sformatf("%0d encode jobs for discards", sb.n_enc - n_enc0));
  if (sb.n_rd_req != n_rd0) sb.fail("AXI read requests for discard fetches");
  // Phase 3: aborts during the re-encode. A slow codec (high ready back-pressure, long
  // latency) keeps jobs queued; the abort comes after the k-th encode job of the fetch.
  env.codec.bp      = 80;
  env.codec.lat_min = 40;
  env.codec.lat_max = 160;
  ids.delete();
  for (int a = 0; a < 4; a++) begin
    dma_prog_rec r;
    int unsigned kth;
    new_cb(1'b0, rand_t(), full, idx);
    r   = sb.progs[idx];
    kth = (a == 0) ? 1 : 1 + $urandom_range(r.nsec / 2);
    while (cb_jobs_seen(
        r
    ) < kth) begin
      idle(1);
      if (vif.cycle >= limit) begin
        sb.fail($sformatf("watchdog: %s has no encode job %0d", r.name(), kth));
        finish();
      end
    end
    idle($urandom_range(3));
    if (r.all_done) sb.fail($sformatf("bench: %s encoded before its abort", r.name()));
    abort_lock.get();
    env.abort(r.f.tag);
    abort_lock.put();
    ids.push_back(idx);
    wait_all();
  end
  cb_check_err(ids, "re-encode aborted");
  foreach (ids[i]) begin
    if (sb.progs[ids[i]].ev_ready != 0) sb.fail("PROG_READY for an aborted re-encode");
  end
  env.codec.lat_min = 5;
  env.codec.lat_max = 80;
  // Phase 4: a copyback whose tag is aborted before its fetch is presented (the abort
  // reached the DMA while the fetch was pending in the scheduler): it starts in error.
  env.psrc.gap_pct  = 100;
  new_cb(1'b0, rand_t(), full, idx);
  idle(5);
  abort_lock.get();
  env.abort(sb.progs[idx].f.tag);
  abort_lock.put();
  idle(10);
  env.set_bp(30, 30);
  n_enc0 = sb.n_enc;
  wait_all();
  ids.delete();
  ids.push_back(idx);
  cb_check_err(ids, "re-encode of an aborted tag");
  if (sb.n_enc != n_enc0) sb.fail("encode job for a fetch of an aborted tag");
  // Phase 5: random mix of copyback fetches (a fifth discards), host programs and
  // deliveries, aborts, with random back-pressure.
  env.set_bp(10 + $urandom_range(50), 10 + $urandom_range(50));
  n_enc0      = sb.n_reenc_jobs;
  cb_pct      = 50;
  discard_pct = 20;
  abort_pct   = 10;
  raw_pct     = 10;
  erased_pct  = 10;
  batch(50, 20);
  begin
    int n_cb;
    int n_dc;
    int n_ab;
    n_cb = 0;
    n_dc = 0;
    n_ab = 0;
    foreach (sb.progs[i]) begin
      if (!sb.progs[i].f.reenc) continue;
      n_cb++;
      if (sb.progs[i].is_discard()) n_dc++;
      else if (sb.progs[i].aborted) n_ab++;
    end
    $display("%s: %0d copyback fetches (%0d discard, %0d aborted), %0d re-encode jobs", name, n_cb,
             n_dc, n_ab, sb.n_reenc_jobs);
    if ((n_cb < 20) || (n_dc == 0)) sb.fail("random phase: too few copyback or discard fetches");
  end
  // Phase 6: reset with copyback fetches, host programs and deliveries in flight, then clean
  // traffic with copybacks: every fetch after the reset ends by the rules above.
  cb_pct    = 60;
  abort_pct = 10;
  feeders   = 0;
  fork
    feed_progs(30);
    feed_reads(10);
  join_none
  idle($urandom_range(1500, 600));
  #3;
  vif.rst_n = 1'b0;
  epoch++;
  idle(4);
  env.flush_sources();
  sb.clear();
  init_pools();
  feeders = 0;
  @(negedge vif.clk);
  vif.rst_n = 1'b1;
  idle(10);
  abort_pct = 0;
  batch(16, 6);
  begin
    int n_cb;
    n_cb = 0;
    foreach (sb.progs[i]) if (sb.progs[i].f.reenc && sb.progs[i].presented) n_cb++;
    $display("%s: after the reset %0d copyback fetches, %0d re-encode jobs", name, n_cb,
             sb.n_reenc_jobs);
    if (n_cb == 0) sb.fail("no copyback fetch after the reset");
  end
endtask

// Encode jobs taken so far for one fetch.
function int cb_jobs_seen(dma_prog_rec r);
  int n;
  n = 0;
  foreach (r.enc_seen[k]) if (r.enc_seen[k]) n++;
  return n;
endfunction

// Every re-encode fetch of ids ended ready: one prog_ready and one PROG_READY, no error
// event, no free, one encode job per selected sector; the jobs of the phase add up.
function void cb_check_ready(int ids[$], int n_enc0);
  int want;
  want = 0;
  foreach (ids[i]) begin
    dma_prog_rec r;
    r = sb.progs[ids[i]];
    want += r.nsec;
    if ((r.pulse_ok != 1) || (r.pulse_err != 0) || (r.ev_ready != 1) || (r.ev_drained != 0) ||
        (r.frees != 0) || (cb_jobs_seen(
            r
        ) != r.nsec)) begin
      sb.fail($sformatf(
              "%s: prog_ready %0d/%0d, PROG_READY %0d, DRAINED %0d, %0d frees, %0d of %0d %s",
              r.name(),
              r.pulse_ok,
              r.pulse_err,
              r.ev_ready,
              r.ev_drained,
              r.frees,
              cb_jobs_seen(
                  r
              ),
              r.nsec,
              "encode jobs (expected one ready, no error, one job per sector)"
              ));
    end
  end
  if (sb.n_reenc_jobs - n_enc0 != want) begin
    sb.fail($sformatf("%0d re-encode jobs, %0d selected sectors", sb.n_reenc_jobs - n_enc0, want));
  end
endfunction

// Every fetch of ids ended in error: its whole chain freed, one DRAINED and one
// prog_ready with err, no PROG_READY, no prog_ready without err.
function void cb_check_err(int ids[$], string what);
  foreach (ids[i]) begin
    dma_prog_rec r;
    r = sb.progs[ids[i]];
    if ((r.pulse_err != 1) || (r.pulse_ok != 0) || (r.ev_drained != 1) || (r.ev_ready != 0) ||
        (r.frees != r.nsec)) begin
      sb.fail($sformatf(
              "%s %s: prog_ready %0d/%0d (ok/err), DRAINED %0d, PROG_READY %0d, %0d of %0d %s",
              what,
              r.name(),
              r.pulse_ok,
              r.pulse_err,
              r.ev_drained,
              r.ev_ready,
              r.frees,
              r.nsec,
              "slots freed (expected err, DRAINED, the whole chain)"
              ));
    end
  end
endfunction
