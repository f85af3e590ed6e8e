// rec_test_cb: the copyback test of the recovery engine bench (rec_cb).
// Function: copyback chapter, Recovery engine. Each copyback is one flow: the command snoop
//   (kind COPYBACK), the source read's attempts (results on one chain, DATA_DONE of kind
//   read, the retry sequence's set features), the outcome, the DMA's answer (PROG_READY or
//   DRAINED) and the program half (events of kind program), with aborts and timeouts at the
//   points of the Error cases table. A model written from the chapter gives the expected
//   outputs: no delivery and no free for any result of a copyback; each retry request with
//   the whole sector mask and the next entry; an erased sector fails without retry; the
//   outcome on cb_o (tag, ok) once, after the attempt's last result (none when the read
//   entry is cut while queued); a done request with restore after any retry; the release
//   only after the program half and the DMA's answer; the completion only after the DMA's
//   answer, the program half, the restore's end and RELEASED (each withheld in turn); its
//   status, result, erased_mask, retries and corrected bits of the last attempt; the die
//   timeout log with the source or destination die. Directed flows for every row of the
//   Error cases table and the OK paths, a reset with copybacks in flight, then random flows
//   on a fixed seed, four at once on four dies, among plain reads. Back-pressure on every
//   output with a ready (env), random input gaps; the cb port's ready is constant high.
// Latency, handshakes: those of rec_test; the bench's cycle watchdog (+max_cycles).
class rec_test_cb extends rec_test;
  typedef enum int {
    RD_NORMAL,  // every attempt runs to its DATA_DONE
    RD_TMO,     // the last attempt times out (data out or not: tmo_land)
    RD_ABORT,   // abort before the outcome, after abort_after results of the last attempt
    RD_CUTQ     // abort while the read entry is queued: both entries cut, no chain
  } rd_end_e;
  typedef enum int {
    PG_OK,        // PROG_READY, program OP_DONE
    PG_FAIL,      // PROG_READY, program OP_DONE with failing planes
    PG_TMO,       // PROG_READY, program TIMEOUT
    PG_RESET,     // PROG_READY, CUT by a channel reset
    PG_AB_REENC,  // abort during the re-encode: DRAINED, CUT
    PG_AB_READY   // abort with the program ready: it runs, real status
  } pg_end_e;

  typedef struct {
    idn_tag_t   tag;
    int         die;
    int         dst;
    idn_smask_t mask;
    bit         en;
    int         attempts;
    int         first;
    int         slot0;
    // per attempt, per selected sector (ordinal): result and corrected bits
    idn_sres_e  res[16][32];
    int         cbits[16][32];
    int         n_att;          // attempts the flow runs (first read included)
    rd_end_e    rd_end;
    bit         tmo_land;       // RD_TMO: one sector landed before the TIMEOUT
    int         abort_after;
    pg_end_e    pg_end;
    logic [1:0] fail_planes;
  } cb_t;

  int unsigned n_flows;
  int unsigned n_retry_flows;
  int unsigned n_erased_flows;
  rec_xfer #(idn_cb_done_t) cb_log[$];
  rec_xfer #(idn_err_ev_t) err_log[$];

  semaphore pin;  // one command snoop, abort or landing pulse at a time (concurrent flows)

  function new(virtual idn_rec_if vif, string name, string test);
    super.new(vif, name, test);
    pin = new(1);
  endfunction

  task cmd_l(idn_cmd_t c);
    pin.get();
    env.cmd(c);
    pin.put();
  endtask

  task abort_l(idn_tag_t tag);
    pin.get();
    env.abort(tag);
    pin.put();
  endtask

  task land_l(idn_tag_t tag, int sect, int slot, int ch);
    pin.get();
    land(tag, sect, slot, ch);
    pin.put();
  endtask

  // Monitors of the outcome port and the error log events.
  task mon();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n) begin
        if (vif.cb_valid && vif.cb_ready) begin
          rec_xfer #(idn_cb_done_t) x = new(vif.cb, vif.cycle);
          cb_log.push_back(x);
        end
        if (vif.err_ev_valid) begin
          rec_xfer #(idn_err_ev_t) e = new(vif.err_ev, vif.cycle);
          err_log.push_back(e);
        end
      end
    end
  endtask

  function int n_cb(idn_tag_t tag);
    int n = 0;
    foreach (cb_log[i]) if (cb_log[i].d.tag == tag) n++;
    return n;
  endfunction

  function int n_rel(idn_tag_t tag);
    return n_dlv(tag, 1'b1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------
  function int nsec(idn_smask_t m);
    return $countones(m);
  endfunction

  // Descriptor-mask bit and dense sector index of the k-th selected sector.
  function int bit_of(idn_smask_t m, int k);
    int n = 0;
    for (int b = 0; b < IDN_SMASK_W; b++) begin
      if (m[b]) begin
        if (n == k) return b;
        n++;
      end
    end
    return -1;
  endfunction

  function int dense_of(idn_smask_t m, int k);
    int b;
    b = bit_of(m, k);
    return (b / IDN_SPP_MAX) * SPP + (b % IDN_SPP_MAX);
  endfunction

  function logic [1:0] planes_of(idn_smask_t m);
    return {|m[31:16], |m[15:0]};
  endfunction

  function idn_cmd_t mk_cb(cb_t c);
    idn_cmd_t x;
    x            = mk_cmd(IDN_NOP_COPYBACK, c.tag, c.die, c.mask, c.en, c.attempts, c.first);
    x.plane_mask = planes_of(c.mask);
    x.block      = IDN_BLOCK_W'(16'h1234 + c.tag);
    x.page       = IDN_PAGE_W'(c.tag);
    x.dst_die    = IDN_DIE_W'(c.dst);
    x.dst_block  = IDN_BLOCK_W'(16'h4321 + c.tag);
    x.dst_page   = IDN_PAGE_W'(c.tag + 1);
    x.dst_t      = idn_t_t'(CFG.T_MAX);
    return x;
  endfunction

  // A channel event with plane mask, failing planes and FAIL status bit.
  function void evp(idn_ev_e e, idn_nop_e kind, idn_tag_t tag, logic [1:0] planes, logic [1:0] fp,
                    bit retry, int idx);
    idn_op_ev_t x;
    x                     = '0;
    x.ev                  = e;
    x.kind                = kind;
    x.plane_mask          = planes;
    x.tag[0]              = tag;
    x.tag[1]              = tag;
    x.fail_planes         = fp;
    x.nstat[IDN_NST_FAIL] = (fp != 0);
    x.retry               = retry;
    x.retry_idx           = IDN_RETRY_W'(idx);
    env.ev_q.push_back(x);
  endfunction

  function bit is_fail(idn_sres_e r);
    return (r != IDN_SR_CLEAN) && (r != IDN_SR_CORRECTED);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Model of the chapter: outcome of the read half
  // ---------------------------------------------------------------------------------------
  // Attempt a of c ends with a retry request (whole mask, entry first + a).
  function bit model_retry(cb_t c, int a);
    bit unc;
    bit era;
    unc = 0;
    era = 0;
    for (int k = 0; k < nsec(c.mask); k++) begin
      if (c.res[a][k] == IDN_SR_ERASED) era = 1;
      else if (is_fail(c.res[a][k])) unc = 1;
    end
    return unc && !era && c.en && (a < c.attempts);
  endfunction

  function bit model_ok(cb_t c, int a);
    for (int k = 0; k < nsec(c.mask); k++) if (is_fail(c.res[a][k])) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // One copyback flow
  // ---------------------------------------------------------------------------------------
  task wait_cb(idn_tag_t tag, int cnt);
    int n;
    n = 0;
    while ((n_cb(
        tag
    ) < cnt) && (n < WAIT_MAX)) begin
      idle(1);
      n++;
    end
    if (n_cb(tag) < cnt) fail($sformatf("copyback %0d: no outcome on cb_o", tag));
  endtask

  // No completion beyond k yet, waiting for what.
  task hold(idn_tag_t tag, int k, string what);
    idle(25 + $urandom_range(15));
    if (n_cpl(tag) != k) fail($sformatf("copyback %0d completed before %s", tag, what));
  endtask

  // The k-th completion of the tag (completions are counted over the whole test).
  task wait_cpl_n(idn_tag_t tag, int k, output rec_xfer#(idn_cpl_req_t) x);
    int n;
    n = 0;
    x = null;
    while ((n_cpl(
        tag
    ) < k) && (n < WAIT_MAX)) begin
      idle(1);
      n++;
    end
    if (n_cpl(tag) < k) begin
      fail($sformatf("no completion of copyback %0d", tag));
      return;
    end
    foreach (env.cpl_log[i]) if (env.cpl_log[i].d.tag == tag) x = env.cpl_log[i];
  endtask

  function bit tmo_log(int e0, idn_tag_t tag, int die);
    for (int i = e0; i < err_log.size(); i++) begin
      if (err_log[i].d.tag == tag && err_log[i].d.code == IDN_ERR_DIE_TMO &&
          int'(err_log[i].d.die) == die) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // One sector result of ordinal k in attempt a; erased results are recorded.
  task send(cb_t c, int a, int k, idn_sres_e res, int cbits, ref idn_smask_t era);
    sec(c.tag, dense_of(c.mask, k), c.slot0 + k, res, cbits);
    if (res == IDN_SR_ERASED) era[bit_of(c.mask, k)] = 1'b1;
  endtask

  task flow (cb_t c);
    rec_xfer #(idn_cpl_req_t) x;
    idn_retry_req_t r;
    int ns;
    int a;
    int retries;
    bit ok;
    bit stopped;
    bit restore_owed;
    idn_smask_t era_sent;  // sectors sent ERASED in the current attempt
    int c0;
    int k_cpl;
    int k_rtr;
    int k_rel;
    int e0;
    int e_tot;
    int e_max;
    idn_smask_t e_res;
    idn_smask_t e_era;
    idn_status_e e_st;
    logic [1:0] planes;
    int order[$];
    ns           = nsec(c.mask);
    planes       = planes_of(c.mask);
    retries      = 0;
    stopped      = 0;
    restore_owed = 0;
    e_res        = '0;
    e_era        = '0;
    era_sent     = '0;
    e_tot        = 0;
    e_max        = 0;
    c0           = n_cb(c.tag);
    k_cpl        = n_cpl(c.tag);
    k_rtr        = n_rtr(c.tag);
    k_rel        = n_rel(c.tag);
    e0           = err_log.size();
    n_flows++;
    cmd_l(mk_cb(c));
    // Read entry cut while queued: two CUT events, no outcome, the release, ABORTED.
    if (c.rd_end == RD_CUTQ) begin
      idle($urandom_range(5));
      abort_l(c.tag);
      evp(IDN_EV_CUT, IDN_NOP_READ, c.tag, planes, 2'b00, 1'b0, 0);
      evp(IDN_EV_CUT, IDN_NOP_PROGRAM, c.tag, planes, 2'b00, 1'b0, 0);
      settle();
      wait_rel(c.tag, k_rel + 1);
      hold(c.tag, k_cpl, "RELEASED");
      dev(IDN_DEV_RELEASED, c.tag, 0);
      wait_cpl_n(c.tag, k_cpl + 1, x);
      check_cpl(x, IDN_ST_ABORTED, '0, 0);
      if (x != null) check(x.d.erased_mask == 0, "erased_mask of an aborted copyback");
      check(n_cb(c.tag) == c0, $sformatf(
            "copyback %0d cut while queued: an outcome on cb_o (no chain exists)", c.tag));
      flow_end(c, k_cpl, k_rel);
      return;
    end
    // Source read attempts.
    ok = 0;
    for (a = 0; a < c.n_att; a++) begin
      bit last;
      int nres;
      last = (a == c.n_att - 1);
      nres = ns;
      era_sent = '0;
      order.delete();
      for (int k = 0; k < ns; k++) order.push_back(k);
      order.shuffle();
      if (last && c.rd_end == RD_TMO) begin
        if (c.tmo_land) begin
          land_l(c.tag, dense_of(c.mask, order[0]), c.slot0 + order[0], c.die % CFG.NUM_CH);
          send(c, a, order[0], c.res[a][order[0]], c.cbits[a][order[0]], era_sent);
          settle();
        end
        evp(IDN_EV_TIMEOUT, IDN_NOP_READ, c.tag, planes, 2'b00, a > 0,
            (a > 0) ? c.first + a - 1 : 0);
        settle();
        if (c.tmo_land) begin
          // The outcome is decided TIMEOUT but pushed once every result is back.
          check(n_cb(c.tag) == c0, $sformatf(
                "copyback %0d: outcome pushed at the TIMEOUT with results to come", c.tag));
          for (int i = 1; i < ns; i++) begin
            send(c, a, order[i], ($urandom_range(1) == 0) ? IDN_SR_DROPPED : c.res[a][order[i]], 0,
                 era_sent);
          end
        end
        break;
      end
      for (int i = 0; i < ns; i++) begin
        if (last && c.rd_end == RD_ABORT && i == c.abort_after) begin
          settle();
          abort_l(c.tag);
          stopped = 1;
          settle();
        end
        send(c, a, order[i], (stopped && $urandom_range(1
             ) == 0) ? IDN_SR_DROPPED : c.res[a][order[i]], c.cbits[a][order[i]], era_sent);
        // A repeated result of a sector no longer pending frees nothing.
        if (!stopped && $urandom_range(7) == 0) begin
          sec(c.tag, dense_of(c.mask, order[i]), c.slot0 + order[i], c.res[a][order[i]], 0);
        end
      end
      if (last && c.rd_end == RD_ABORT && c.abort_after >= ns) begin
        settle();
        abort_l(c.tag);
        stopped = 1;
      end
      settle();
      check(n_cb(c.tag) == c0, $sformatf(
            "copyback %0d: outcome before the attempt's data was out", c.tag));
      evp(IDN_EV_DATA_DONE, IDN_NOP_READ, c.tag, planes, 2'b00, a > 0,
          (a > 0) ? c.first + a - 1 : 0);
      if ($urandom_range(1) == 0) begin
        evp(IDN_EV_OP_DONE, IDN_NOP_READ, c.tag, planes, 2'b00, a > 0,
            (a > 0) ? c.first + a - 1 : 0);
      end
      settle();
      if (!stopped && model_retry(c, a)) begin
        wait_rtr(c.tag, k_rtr + a + 1, r);
        check(!r.done && (r.sect_mask == c.mask) && (r.retry_idx == IDN_RETRY_W'(c.first + a)),
              $sformatf(
              "copyback %0d retry %0d: done %0d mask %08h entry %0d, expected 0, %08h, %0d",
              c.tag,
              a + 1,
              r.done,
              r.sect_mask,
              r.retry_idx,
              c.mask,
              c.first + a
              ));
        check(n_cb(c.tag) == c0, $sformatf("copyback %0d: outcome with a retry", c.tag));
        retries++;
        restore_owed = 1;
        evp(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, c.tag, 2'b00, 2'b00, 1'b0, c.first + a);
        if (last) fail("bench: a retry after the last attempt of the flow");
        continue;
      end
      if (!last) fail("bench: flow has attempts after the outcome");
      ok = !stopped && model_ok(c, a);
      // Expected fields of a read that ended its attempt.
      for (int k = 0; k < ns; k++) begin
        if (c.res[a][k] == IDN_SR_CORRECTED) begin
          e_tot += c.cbits[a][k];
          if (c.cbits[a][k] > e_max) e_max = c.cbits[a][k];
        end
        if (is_fail(c.res[a][k])) e_res[bit_of(c.mask, k)] = 1'b1;
        if (c.res[a][k] == IDN_SR_ERASED) e_era[bit_of(c.mask, k)] = 1'b1;
      end
      if (!stopped && e_era != era_sent) fail("bench: erased sectors sent differ from the flow");
    end
    // The outcome, once.
    wait_cb(c.tag, c0 + 1);
    begin
      rec_xfer #(idn_cb_done_t) o;
      o = null;
      foreach (cb_log[i]) if (cb_log[i].d.tag == c.tag) o = cb_log[i];
      if (o != null) begin
        check(o.d.ok == ok, $sformatf(
              "copyback %0d: outcome ok %0d, expected %0d", c.tag, o.d.ok, ok));
      end
    end
    // The done request after any retry (the level was changed: restore); none after a
    // timeout (the channel reset restores the level).
    if (c.rd_end == RD_TMO) restore_owed = 0;
    if (retries > 0 && c.rd_end != RD_TMO) begin
      wait_rtr(c.tag, k_rtr + retries + 1, r);
      check(
          r.done && r.restore, $sformatf(
          "copyback %0d: done request done %0d restore %0d, expected 1, 1", c.tag, r.done, r.restore
          ));
    end
    // Expected completion.
    if (c.rd_end == RD_TMO) e_st = IDN_ST_TIMEOUT;
    else if (stopped) e_st = IDN_ST_ABORTED;
    else if (!ok) e_st = IDN_ST_UNCORR;
    else begin
      case (c.pg_end)
        PG_FAIL: e_st = IDN_ST_PROG_FAIL;
        PG_TMO: e_st = IDN_ST_TIMEOUT;
        PG_RESET: e_st = IDN_ST_RESET_ABORT;
        PG_AB_REENC: e_st = IDN_ST_ABORTED;
        PG_AB_READY: e_st = (c.fail_planes != 0) ? IDN_ST_PROG_FAIL : IDN_ST_OK;
        default: e_st = IDN_ST_OK;
      endcase
    end
    if (c.rd_end == RD_TMO) begin
      check(tmo_log(e0, c.tag, c.die), $sformatf(
            "copyback %0d: no die timeout log of source die %0d", c.tag, c.die));
    end
    // An abort during the re-encode: the outcome was sent ok, the DMA answers DRAINED.
    if (ok && c.pg_end == PG_AB_REENC) begin
      abort_l(c.tag);
      stopped = 1;
      settle();
    end
    // The DMA's answer, the program's end and the restore's end, in random order, each
    // withheld for a while: no completion before the last.
    begin
      int fin[$];
      fin.push_back(0);  // DMA answer (and, for an abort, the abort before it)
      fin.push_back(1);  // program end
      if (restore_owed) fin.push_back(2);
      fin.shuffle();
      // PROG_READY comes before the program is issued, so before its end; a CUT after an
      // abort comes after the abort.
      if (ok && c.pg_end != PG_AB_REENC) begin
        foreach (fin[i]) if (fin[i] == 0) fin.delete(i);
        fin.push_front(0);
      end
      foreach (fin[i]) begin
        case (fin[i])
          0: begin
            hold(c.tag, k_cpl, "the DMA's answer");
            if (ok && c.pg_end == PG_AB_REENC) begin
              dev(IDN_DEV_DRAINED, c.tag, 0);
            end else if (ok) begin
              dev(IDN_DEV_PROG_READY, c.tag, 0);
            end else begin
              dev(IDN_DEV_DRAINED, c.tag, 0);
            end
          end
          1: begin
            hold(c.tag, k_cpl, "the program half's end");
            check(n_rel(c.tag) == k_rel, $sformatf(
                  "copyback %0d: release before its program half ended", c.tag));
            if (!ok || c.pg_end == PG_AB_REENC || c.pg_end == PG_RESET) begin
              evp(IDN_EV_CUT, IDN_NOP_PROGRAM, c.tag, planes, 2'b00, 1'b0, 0);
            end else if (c.pg_end == PG_TMO) begin
              evp(IDN_EV_TIMEOUT, IDN_NOP_PROGRAM, c.tag, planes, 2'b00, 1'b0, 0);
            end else begin
              if (c.pg_end == PG_AB_READY) begin
                abort_l(c.tag);
                stopped = 1;
                settle();
              end
              evp(IDN_EV_OP_DONE, IDN_NOP_PROGRAM, c.tag, planes,
                  (c.pg_end == PG_OK) ? 2'b00 : c.fail_planes, 1'b0, 0);
            end
          end
          default: begin
            hold(c.tag, k_cpl, "the restore's end");
            evp(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, c.tag, 2'b00, 2'b00, 1'b0, c.first + retries);
          end
        endcase
        settle();
      end
    end
    if (c.pg_end == PG_TMO && ok) begin
      check(tmo_log(e0, c.tag, c.dst), $sformatf(
            "copyback %0d: no die timeout log of destination die %0d", c.tag, c.dst));
    end
    if (stopped) begin
      wait_rel(c.tag, k_rel + 1);
      hold(c.tag, k_cpl, "RELEASED");
      dev(IDN_DEV_RELEASED, c.tag, 0);
    end else begin
      check(n_rel(c.tag) == k_rel, $sformatf("copyback %0d: a release without an abort", c.tag));
    end
    wait_cpl_n(c.tag, k_cpl + 1, x);
    check_cpl(x, e_st,
              (e_st == IDN_ST_UNCORR) ? e_res : (e_st == IDN_ST_PROG_FAIL) ?
              idn_smask_t'(c.fail_planes) : '0,
              retries);
    if (x != null) begin
      // erased_mask: the erased sectors of a failed read (uncorrectable, erased, timeout or
      // abort of the read: copyback chapter, Operation and Completion), those of the
      // attempt that ended; zero for a read that was ok.
      check(x.d.erased_mask == era_sent, $sformatf(
            "copyback %0d (%s, read end %s, stopped %0d): erased_mask %08h, expected %08h",
            c.tag,
            x.d.status.name(),
            c.rd_end.name(),
            stopped,
            x.d.erased_mask,
            era_sent
            ));
      if (c.rd_end == RD_NORMAL && !stopped) begin
        check((int'(x.d.tot_cbits) == e_tot) && (int'(x.d.max_cbits) == e_max), $sformatf(
              "copyback %0d: corrected bits %0d, most %0d, expected %0d, %0d (last attempt)",
              c.tag,
              x.d.tot_cbits,
              x.d.max_cbits,
              e_tot,
              e_max
              ));
      end
    end
    check(n_cb(c.tag) == c0 + 1, $sformatf(
          "copyback %0d: %0d outcomes on cb_o, expected one", c.tag, n_cb(c.tag) - c0));
    check(n_rtr(c.tag) - k_rtr == retries + ((retries > 0 && c.rd_end != RD_TMO) ? 1 : 0),
          $sformatf(
          "copyback %0d: %0d retry requests, expected %0d",
          c.tag,
          n_rtr(
              c.tag
          ) - k_rtr,
          retries + ((retries > 0 && c.rd_end != RD_TMO) ? 1 : 0)
          ));
    flow_end(c, k_cpl, k_rel);
  endtask

  // Checks common to every flow: no delivery, no free of the chain, one completion.
  task flow_end(cb_t c, int k_cpl, int k_rel);
    idle(10);
    check(n_dlv(c.tag, 1'b0) == 0, $sformatf(
          "copyback %0d: %0d deliveries (a copyback's results push none)", c.tag, n_dlv(c.tag, 1'b0)
          ));
    for (int k = 0; k < nsec(c.mask); k++) begin
      check(n_free(c.slot0 + k) == 0, $sformatf(
            "copyback %0d: slot %0d freed by the engine (the chain stays until programmed or %s",
            c.tag,
            c.slot0 + k,
            "discarded)"
            ));
    end
    check(n_cpl(c.tag) == k_cpl + 1, $sformatf(
          "copyback %0d: %0d completions", c.tag, n_cpl(c.tag) - k_cpl));
    check(n_rel(c.tag) <= k_rel + 1, $sformatf(
          "copyback %0d: %0d releases", c.tag, n_rel(c.tag) - k_rel));
    check_after_cpl(c.tag);
  endtask

  // ---------------------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------------------
  function cb_t base(idn_tag_t tag, int die, int dst, idn_smask_t mask);
    cb_t c;
    c.tag         = tag;
    c.die         = die;
    c.dst         = dst;
    c.mask        = mask;
    c.en          = 1'b1;
    c.attempts    = 3;
    c.first       = 2;
    c.slot0       = 100 + 40 * (tag % 16);
    c.n_att       = 1;
    c.rd_end      = RD_NORMAL;
    c.tmo_land    = 1'b0;
    c.abort_after = 0;
    c.pg_end      = PG_OK;
    c.fail_planes = 2'b00;
    for (int a = 0; a < 16; a++) begin
      for (int k = 0; k < 32; k++) begin
        c.res[a][k]   = IDN_SR_CLEAN;
        c.cbits[a][k] = 0;
      end
    end
    return c;
  endfunction

  // A mask of both planes: sectors 0..2 of plane 0 and sector SPP-1 of plane 1.
  function idn_smask_t mask2();
    return 32'h7 | (32'h1 << (16 + SPP - 1));
  endfunction

  task directed();
    cb_t c;
    // OK without retry: corrected bits of the attempt.
    c = base(1, 0, 1, mask2());
    c.res[0][1] = IDN_SR_CORRECTED;
    c.cbits[0][1] = 5;
    c.res[0][3] = IDN_SR_CORRECTED;
    c.cbits[0][3] = 9;
    flow (c);
    // Uncorrectable, then a retry that corrects: whole-mask request, restore, counts of the
    // last attempt only.
    c             = base(2, 1, 1, mask2());
    c.n_att       = 2;
    c.res[0][1]   = IDN_SR_UNC_CRC;
    c.res[0][2]   = IDN_SR_CORRECTED;
    c.cbits[0][2] = 30;
    c.res[1][1]   = IDN_SR_CORRECTED;
    c.cbits[1][1] = 7;
    flow (c);
    // Uncorrectable after every retry (three attempts after the first).
    c = base(3, 2, 0, 'h3);
    c.attempts = 2;
    c.n_att    = 3;
    for (int a = 0; a < 3; a++) c.res[a][0] = (a == 1) ? IDN_SR_UNC_DEG : IDN_SR_UNC_ROOTS;
    c.res[2][1] = IDN_SR_UNC_ATAG;
    flow (c);
    // Uncorrectable with retry disabled.
    c           = base(4, 3, 2, 'h1);
    c.en        = 1'b0;
    c.res[0][0] = IDN_SR_UNC_CRC;
    flow (c);
    // An erased source sector: no retry although uncorrectable sectors and attempts remain.
    c = base(5, 0, 3, mask2());
    c.res[0][0] = IDN_SR_ERASED;
    c.res[0][2] = IDN_SR_UNC_CRC;
    c.res[0][3] = IDN_SR_ERASED;
    flow (c);
    n_erased_flows++;
    // An erased sector on a retry attempt.
    c           = base(6, 1, 0, 'h3);
    c.n_att     = 2;
    c.res[0][1] = IDN_SR_UNC_CRC;
    c.res[1][0] = IDN_SR_ERASED;
    flow (c);
    n_erased_flows++;
    // Source read timeout, no data out; and with a sector landed and results to come.
    c = base(7, 2, 2, 'h7);
    c.rd_end = RD_TMO;
    flow (c);
    c = base(8, 3, 1, mask2());
    c.rd_end = RD_TMO;
    c.tmo_land = 1'b1;
    flow (c);
    // Timeout of a retry attempt.
    c           = base(9, 0, 1, 'h3);
    c.n_att     = 2;
    c.res[0][0] = IDN_SR_UNC_CRC;
    c.rd_end    = RD_TMO;
    flow (c);
    // Abort before the read's outcome: before any result, in the middle, after the last.
    for (int k = 0; k < 3; k++) begin
      c             = base(idn_tag_t'(10 + k), k, 3 - k, mask2());
      c.rd_end      = RD_ABORT;
      c.abort_after = (k == 0) ? 0 : (k == 1) ? 2 : 4;
      flow (c);
    end
    // Abort while the read entry is queued.
    c = base(13, 1, 2, 'h1);
    c.rd_end = RD_CUTQ;
    flow (c);
    // Abort during the re-encode; abort with the program ready (OK, and failing).
    c = base(14, 2, 3, mask2());
    c.pg_end = PG_AB_REENC;
    flow (c);
    c = base(15, 3, 0, 'h3);
    c.pg_end = PG_AB_READY;
    flow (c);
    c             = base(1, 0, 0, mask2());
    c.pg_end      = PG_AB_READY;
    c.fail_planes = 2'b10;
    flow (c);
    // Destination status failure (each plane), program timeout, channel reset after issue.
    c             = base(2, 1, 2, mask2());
    c.pg_end      = PG_FAIL;
    c.fail_planes = 2'b11;
    flow (c);
    c             = base(3, 2, 3, 'h1);
    c.pg_end      = PG_FAIL;
    c.fail_planes = 2'b01;
    flow (c);
    c = base(4, 3, 1, 'h7);
    c.pg_end = PG_TMO;
    flow (c);
    c = base(5, 0, 2, mask2());
    c.pg_end = PG_RESET;
    flow (c);
  endtask

  // Reset with copybacks in flight: one whose outcome was sent (waiting for the DMA's answer)
  // and one in the middle of its read (one result of two). After the reset nothing of them
  // comes out (no outcome, retry request, delivery, free or completion), and new copybacks
  // of the same tags run as the model says.
  task reset_mid();
    cb_t c;
    int  n_c;
    int  n_o;
    int  n_r;
    int  n_d;
    int  n_f;
    c = base(1, 0, 1, 'h3);
    cmd_l(mk_cb(c));
    sec(1, 0, c.slot0, IDN_SR_CLEAN, 0);
    sec(1, 1, c.slot0 + 1, IDN_SR_CORRECTED, 2);
    evp(IDN_EV_DATA_DONE, IDN_NOP_READ, 1, 2'b01, 2'b00, 1'b0, 0);
    settle();
    c = base(2, 1, 0, 'h3);
    cmd_l(mk_cb(c));
    sec(2, 0, c.slot0, IDN_SR_UNC_CRC, 0);
    settle();
    check(n_cb(1) != 0, "copyback 1: no outcome before the reset");
    n_c = env.cpl_log.size();
    n_o = cb_log.size();
    n_r = env.rtr_log.size();
    n_d = env.dlv_log.size();
    n_f = env.free_log.size();
    vif.rst_n = 1'b0;
    idle(5);
    vif.rst_n = 1'b1;
    idle(100);
    check(
        env.cpl_log.size() == n_c && cb_log.size() == n_o && env.rtr_log.size() == n_r &&
          env.dlv_log.size() == n_d && env.free_log.size() == n_f,
        "an output of a copyback after the reset");
    c = base(1, 0, 1, 'h3);
    c.pg_end = PG_FAIL;
    c.fail_planes = 2'b01;
    flow (c);
    c           = base(2, 1, 0, 'h3);
    c.n_att     = 2;
    c.res[0][1] = IDN_SR_UNC_CRC;
    flow (c);
  endtask

  // A random flow on die die with tag tag.
  function cb_t rand_flow(idn_tag_t tag, int die);
    cb_t c;
    idn_smask_t m;
    int ns;
    int p;
    do begin
      m = $urandom();
      m &= ((32'h1 << SPP) - 1) | (((32'h1 << SPP) - 1) << 16);
      if ($urandom_range(2) == 0) m &= 32'hFFFF;
    end while (m == 0);
    c          = base(tag, die, $urandom_range(idn_num_dies(CFG) - 1), m);
    ns         = nsec(m);
    c.en       = ($urandom_range(3) != 0);
    c.attempts = $urandom_range(3);
    c.first    = $urandom_range(15 - c.attempts);
    // Attempts: each may retry while the model allows; the last decides.
    c.n_att    = 0;
    for (int a = 0; a < 16; a++) begin
      for (int k = 0; k < ns; k++) begin
        p = $urandom_range(99);
        c.res[a][k]   = (p < 60) ? IDN_SR_CLEAN : (p < 82) ? IDN_SR_CORRECTED :
            (p < 86) ? IDN_SR_ERASED : idn_sres_e'(3 + $urandom_range(3));
        c.cbits[a][k] = (c.res[a][k] == IDN_SR_CORRECTED) ? 1 + $urandom_range(CFG.T_MAX - 1) : 0;
      end
      c.n_att = a + 1;
      if (!model_retry(c, a)) break;
    end
    p = $urandom_range(99);
    c.rd_end = (p < 75) ? RD_NORMAL : (p < 85) ? RD_TMO : (p < 95) ? RD_ABORT : RD_CUTQ;
    if (c.rd_end == RD_CUTQ) c.n_att = 1;
    c.tmo_land    = $urandom_range(1);
    c.abort_after = $urandom_range(ns);
    c.pg_end      = pg_end_e'($urandom_range(5));
    c.fail_planes = planes_of(m) & 2'($urandom_range(3));
    if (c.fail_planes == 0) c.fail_planes = planes_of(m);
    if (c.n_att > 1) n_retry_flows++;
    return c;
  endfunction

  // A plain read among the copybacks: its sectors are delivered and it completes OK.
  task plain_read(idn_tag_t tag, int die, int slot);
    rec_xfer #(idn_cpl_req_t) x;
    int c0;
    c0 = n_cpl(tag);
    cmd_l(mk_cmd(IDN_NOP_READ, tag, die, 'h3, 1'b0, 0, 0));
    sec(tag, 0, slot, IDN_SR_CLEAN, 0);
    sec(tag, 1, slot + 1, IDN_SR_CORRECTED, 1);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(n_dlv(tag, 1'b0) >= 2, "a plain read's sectors not delivered");
    dev(IDN_DEV_DELIVERED, tag, 0);
    dev(IDN_DEV_DELIVERED, tag, 1);
    settle();
    check(n_cpl(tag) == c0 + 1, "no completion of a plain read");
  endtask

  int active;

  // Flow f of round i: a copyback on die f (tags 4..11, two rounds apart), or a plain read
  // (tags 12..15) one time in five.
  task one_random(int i, int f);
    cb_t c;
    if ($urandom_range(4) == 0) begin
      plain_read(idn_tag_t'(12 + f), f, 900 + 4 * f);
    end else begin
      c = rand_flow(idn_tag_t'(4 * ((i % 2) + 1) + f), f);
      flow (c);
    end
    active--;
  endtask

  task random_flows(int n);
    for (int i = 0; i < n; i++) begin
      for (int f = 0; f < 4; f++) begin
        automatic int ff = f;
        automatic int ii = i;
        active++;
        fork
          one_random(ii, ff);
        join_none
      end
      while (active != 0) idle(1);
    end
  endtask

  // The reset and verdict of rec_test::run, with this class's test.
  task run();
    idn_ctl_t c;
    env.idle_inputs();
    c = '0;
    c.opt[IDN_OPT_RETRY_FADDR].en = 1'b1;
    c.opt[IDN_OPT_RETRY_FADDR].code = 8'h89;
    vif.ctl = c;
    vif.rst_n = 1'b0;
    env.start();
    fork
      mon();
    join_none
    idle(5);
    vif.rst_n = 1'b1;
    idle(5);
    case (test)
      "rec_cb": begin
        directed();
        reset_mid();
        random_flows(12);
        $display("%s: %0d copyback flows (%0d with retries, %0d directed erased), %0d outcomes",
                 name, n_flows, n_retry_flows, n_erased_flows, cb_log.size());
        if (n_retry_flows == 0) fail("random flows without a retry");
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    idle(50);
    vif.test_done = 1'b1;
    if (errors != 0) begin
      $display("IDN-TEST FAIL %s: %0d errors, first at %s", name, errors, first_err);
      $fatal(1, "test failed");
    end
    $display("IDN-TEST PASS %s", name);
    $finish;
  endtask
endclass
