// dma_drain_edge: test dma_drain_edge of the DMA bench (members of dma_test, included there).
// Function: DMA chapter, Read delivery, Errors and abort, and Stop state and release. A
//   delivery of a stopped tag accepted in the cycle the last entry of the tag in error retires
//   inherits the error: the episode reports one DRAINED (from the new entry). One accepted a
//   cycle later starts a new episode with a DRAINED of its own; one accepted earlier is busy
//   at the retire, and the episode reports one. Each trial: a blocker delivery of another tag
//   fills the free and event output registers while both ports are held (a retire waits for
//   both); the first delivery D1 of tag T goes into error (a write error on its sector, or an
//   abort of T) and waits with its responses back; then the ports are released and the second
//   delivery D2 of T is presented at a swept distance from the release, the event port
//   released at a swept skew from the free port. D1's retire cycle is the scoreboard's (its
//   free's first presentation); the offset is D2's acceptance cycle minus it. DRAINED events
//   of T are counted on the event port: one expected for an offset up to 0, two from 1.
//   A third variant (write error) presents D2 of another, clean tag instead: it inherits
//   nothing and is delivered, and D1 reports the one DRAINED at every offset. Offsets are
//   counted per variant and printed; the test fails unless -1, 0 and +1 occurred in each.
// Latency, handshakes: none.

int unsigned edge_drained[int];  // DRAINED events per tag, counted on the event port

task edge_mon();
  forever begin
    bit v, r;
    idn_dma_ev_t e;
    @(posedge vif.clk);
    v = vif.dma_ev_valid;
    r = vif.dma_ev_ready;
    e = vif.dma_ev;
    if (vif.rst_n && v && r && (e.ev == IDN_DEV_DRAINED)) begin
      if (!edge_drained.exists(int'(e.tag))) edge_drained[int'(e.tag)] = 0;
      edge_drained[int'(e.tag)]++;
    end
  end
endtask

// A wait of a trial that did not end in time fails the test (the trial's own watchdog).
task edge_wait_fail(string what);
  sb.fail($sformatf("watchdog: %s not reached in time%s", what, sb.pending()));
  finish();
endtask

// The end of a trial: every delivery resolved (DELIVERED or covered by a DRAINED) and every
// release answered, within 5,000 cycles.
task edge_settle(string what);
  longint unsigned t0;
  t0 = vif.cycle;
  while (!(env.dsrc.idle() && sb.all_done())) begin
    idle(1);
    if (vif.cycle > t0 + 5000) edge_wait_fail(what);
  end
endtask

// Variants: 0 write error on D1's sector, 1 abort of T, 2 write error with D2 of another tag.
function string edge_mode_name(int mode);
  case (mode)
    0: return "write error";
    1: return "abort";
    default: return "write error, D2 of another tag";
  endcase
endfunction

// One trial of variant mode. d: the falling edge, counted from the free port's release, at
// which D2's presentation is allowed; s: the same for the event port's release. Returns the
// offset of D2's acceptance to D1's retire.
task edge_trial(int mode, int d, int s, output int off);
  dma_rcmd blk;
  dma_rcmd rc;
  dma_rcmd oth;
  dma_dlv_rec b;
  dma_dlv_rec d1;
  dma_dlv_rec d2;
  idn_smask_t m;
  longint unsigned t0;
  int lo;
  int hi;
  int exp_n;
  int got_n;
  bit ok;
  wait_all();
  // The blocker: one sector of its own tag, without error.
  m    = '0;
  m[0] = 1'b1;
  new_rcmd(1'b0, CFG.T_MAX, m, SGL_SIMPLE, 1'b0, blk);
  blk.sects.delete();
  blk.sects.push_back(dense_of_bit(0));
  // Tag T: D1 (bit 0, its write error or the abort) and, in variants 0 and 1, D2 (bit 1).
  m[1] = 1'b1;
  new_rcmd(1'b0, CFG.T_MAX, m, SGL_SIMPLE, 1'b0, rc);
  rc.sects.delete();
  rc.sects.push_back(dense_of_bit(0));
  if (mode != 2) rc.sects.push_back(dense_of_bit(1));
  if (mode != 1) begin
    sb.hm.set_err(sb.sgl_addr(rc.sgl, longint'($urandom_range(SB - 1)), ok));
    rc.err = 1'b1;
  end
  oth = rc;
  if (mode == 2) begin
    m[1] = 1'b0;
    new_rcmd(1'b0, CFG.T_MAX, m, SGL_SIMPLE, 1'b0, oth);
    oth.sects.delete();
    oth.sects.push_back(dense_of_bit(0));
    edge_drained[int'(oth.tag)] = 0;
  end
  edge_drained[int'(rc.tag)] = 0;
  env.fs.bp = 100;
  env.evs.bp = 100;
  send_dlv(blk);
  blk.stop = 1'b1;
  b = sb.dlvs[blk.dlv_idx[0]];
  t0 = vif.cycle;
  while (!b.free_pres) begin
    idle(1);
    if (vif.cycle > t0 + 2000) edge_wait_fail("the blocker's retire");
  end
  send_dlv(rc);
  d1 = sb.dlvs[rc.dlv_idx[0]];
  t0 = vif.cycle;
  while (!d1.accepted || ((mode != 1) && !d1.err_resp)) begin
    idle(1);
    if (vif.cycle > t0 + 2000) edge_wait_fail("D1's acceptance and error response");
  end
  if (mode == 1) begin
    idle($urandom_range(40));
    abort_lock.get();
    env.abort(rc.tag);
    abort_lock.put();
  end
  // Every response of D1 back (write latency at most 40 cycles, no write back-pressure).
  idle(150);
  if (d1.free_pres || (d1.wr_out != 0)) begin
    sb.fail($sformatf(
            "bench: %s retired or has %0d responses outstanding while the ports are held",
            d1.name(),
            d1.wr_out
            ));
  end
  env.dsrc.gap_pct = 100;
  send_dlv(oth);
  rc.stop = 1'b1;
  oth.stop = 1'b1;
  d2 = sb.dlvs[oth.dlv_idx[oth.dlv_idx.size()-1]];
  lo = (d < s) ? d : s;
  if (lo > 0) lo = 0;
  hi = (d > s) ? d : s;
  if (hi < 0) hi = 0;
  // Each setting made just after a falling edge takes effect at the next one, where the
  // sinks set their ready and the source presents.
  @(negedge vif.clk);
  #1;
  for (int c = lo; c <= hi; c++) begin
    if (c == d) env.dsrc.gap_pct = 0;
    if (c == 0) env.fs.bp = 0;
    if (c == s) env.evs.bp = 0;
    if (c < hi) begin
      @(negedge vif.clk);
      #1;
    end
  end
  edge_settle($sformatf(
              "the end of the trial (%s, D2 at %0d, event port at %0d)", edge_mode_name(mode), d, s
              ));
  env.dsrc.gap_pct = 0;
  if (!d1.free_pres || !d1.ret_exact || !d2.accepted) begin
    sb.fail($sformatf(
            "bench: the retire cycle of %s is not known exactly (free presented %0d, %s %0d)",
            d1.name(),
            d1.free_pres,
            "exact",
            d1.ret_exact
            ));
    off = 1000;
    return;
  end
  off   = int'(d2.acc_cycle) - int'(d1.ret_cycle);
  exp_n = ((off <= 0) || (mode == 2)) ? 1 : 2;
  got_n = edge_drained[int'(rc.tag)];
  $display("%s: %s: D2 at %0d, event port at %0d: D1 retired at cycle %0d, %s %0d %s", name,
           edge_mode_name(mode), d, s, d1.ret_cycle, "D2 accepted at offset", off,
           $sformatf("(%0d DRAINED of tag %0d)", got_n, rc.tag));
  if (got_n != exp_n) begin
    sb.fail($sformatf(
            "%0d DRAINED for tag %0d, expected %0d: D2 (%s) accepted %0d cycles after %s %s",
            got_n,
            rc.tag,
            exp_n,
            edge_mode_name(
                mode
            ),
            off,
            "the retire of the last entry of the tag in error (DMA chapter, Read delivery,",
            "Errors and abort: one DRAINED per error episode)"
            ));
  end
  if (mode == 2) begin
    // Another tag's delivery inherits nothing: D1 stays the last entry of T in error.
    if (!d1.drain_rep || !d2.delivered || (edge_drained[int'(oth.tag)] != 0)) begin
      sb.fail($sformatf(
              "%s accepted %0d cycles after the retire of %s: D1 reported DRAINED %0d, %s %0d, %s",
              d2.name(),
              off,
              d1.name(),
              d1.drain_rep,
              "D2 DELIVERED",
              d2.delivered,
              $sformatf(
                  "%0d DRAINED of its tag (expected 1, 1, 0)", edge_drained[int'(oth.tag)]
              )
              ));
    end
    return;
  end
  // The entry that reports: D2 when it was accepted in or after the retire's cycle, and D1
  // too when D2 came after it; before it, whichever of the two retired last.
  if ((off == 0) && (d1.drain_rep || !d2.drain_rep)) begin
    sb.fail($sformatf(
            "%s accepted in the retire cycle of %s: DRAINED reported by D1 %0d, D2 %0d %s",
            d2.name(),
            d1.name(),
            d1.drain_rep,
            d2.drain_rep,
            "(expected by D2 only, which inherits the error)"
            ));
  end
  if ((off > 0) && !(d1.drain_rep && d2.drain_rep)) begin
    sb.fail($sformatf(
            "%s accepted %0d cycles after the retire of %s: DRAINED by D1 %0d, D2 %0d %s",
            d2.name(),
            off,
            d1.name(),
            d1.drain_rep,
            d2.drain_rep,
            "(expected by both: two episodes)"
            ));
  end
  if (d1.delivered || d2.delivered || (d2.wr_reqs != 0)) begin
    sb.fail($sformatf(
            "DELIVERED for D1 %0d or D2 %0d, or %0d write requests of %s accepted while %s",
            d1.delivered,
            d2.delivered,
            d2.wr_reqs,
            d2.name(),
            "its tag was stopped"
            ));
  end
endtask

task run_drain_edge();
  int n_hit [int];  // trials per variant and offset: key mode * 10000 + offset
  int s_list[3] = '{0, 2, -2};
  env.set_bp(20, 20);
  env.set_lat(4, 40);
  env.wr.rsp_bp = 0;
  env.wr.req_bp = 0;
  env.wr.dat_bp = 0;
  fork
    edge_mon();
  join_none
  for (int mode = 0; mode < 3; mode++) begin
    for (int d = -4; d <= 6; d++) begin
      foreach (s_list[k]) begin
        int off;
        edge_trial(mode, d, s_list[k], off);
        if (!n_hit.exists(mode * 10000 + off)) n_hit[mode*10000+off] = 0;
        n_hit[mode*10000+off]++;
      end
    end
  end
  for (int mode = 0; mode < 3; mode++) begin
    string h;
    h = "";
    for (int off = -4000; off <= 4000; off++) begin
      if (n_hit.exists(mode * 10000 + off))
        h = {h, $sformatf(" %0d:%0d", off, n_hit[mode*10000+off])};
    end
    $display("%s: %s, trials per offset (acceptance minus retire):%s", name, edge_mode_name(mode),
             h);
    for (int off = -1; off <= 1; off++) begin
      if (!n_hit.exists(mode * 10000 + off)) begin
        sb.fail($sformatf(
                "%s: no D2 accepted at offset %0d to the retire %s",
                edge_mode_name(
                    mode
                ),
                off,
                "of the last entry of its tag in error"
                ));
      end
    end
  end
endtask
