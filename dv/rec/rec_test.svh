// rec_test: directed tests of the recovery engine (recovery engine chapter; interface
//   chapter, unit ports and inter-unit interfaces).
// Function: each test drives a command and the scheduler, codec and DMA events that the
//   specification defines for one case, and checks deliveries, releases, frees, retry
//   requests and the completion (fields, and the order against the events it must wait for).
//   Expected values come from the specification of each case, written out per test.
//   Tests: rec_drained (a stopped read whose deliveries are still queued in the engine when
//   the DMA reports DRAINED), rec_faddr_clear (the retry feature address disabled during a
//   retry, with and without a level set), rec_stale (a late OP_DONE and DATA_DONE of the
//   previous attempt), rec_axi_retry (SLVERR on a retry attempt's delivery, then the next
//   command of the die), rec_abort_prog (a program aborted while waiting for slots; an abort
//   of an idle tag), rec_abort_read (a read aborted while the channel streams its page out,
//   while the codec holds its sectors and while the DMA writes its data; each then reused),
//   rec_tmo_data (a read times out after its data output began: completion after its last
//   sector result), rec_tmo_abort (the same with an abort, and with an AXI error whose
//   delivery is still queued when DRAINED arrives), rec_tmo_nodata (a timeout before any
//   data, of a first read and of a retry attempt: completion at once), rec_tag_reuse (the
//   next command of a tag in the first possible cycle: after a done request without restore
//   that the scheduler's port holds, and after an abort of the idle tag), rec_xor (XOR
//   engine chapter, Integration: the final sector of an accumulating read marked xlast, on
//   its last delivery only, also after a retry; a read without XOR control marks none;
//   every accumulate sends one outcome at its completion, with cancel when it ended without
//   its final word, poisoning when its status is not OK: uncorrectable after a delivery,
//   aborted with nothing delivered, an AXI error after its final sector, aborted after its
//   final sector's delivery; an accumulating program aborted after its fetch and before it),
//   rec_abort_cut (an aborted program, erase or copyback program cut by a channel reset after
//   it reached the die, or before; a program aborted after its confirm and polled),
//   rec_abort_erase (an aborted erase whose confirm was issued, DATA_DONE of kind erase, cut
//   by a channel reset or polled; one cut before its confirm; one not aborted).
class rec_test;
  virtual idn_rec_if vif;
  string name;
  string test;
  rec_env env;
  int errors;
  string first_err;
  localparam int unsigned WAIT_MAX = 3000;

  function new(virtual idn_rec_if vif, string name, string test);
    this.vif  = vif;
    this.name = name;
    this.test = test;
    env       = new(vif);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("cycle %0d: %s", vif.cycle, msg);
    $display("IDN-ERR %s cycle %0d: %s", name, vif.cycle, msg);
  endfunction

  function void check(bit ok, string msg);
    if (!ok) fail(msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------
  function idn_cmd_t mk_cmd(idn_nop_e kind, idn_tag_t tag, int die, idn_smask_t mask, bit en,
                            int attempts, int first);
    idn_cmd_t c;
    c                = '0;
    c.tag            = tag;
    c.kind           = kind;
    c.die            = IDN_DIE_W'(die);
    c.plane_mask     = 2'b01;
    c.sect_mask      = mask;
    c.t              = idn_t_t'(CFG.T_MIN);
    c.retry.en       = en;
    c.retry.attempts = IDN_RETRY_W'(attempts);
    c.retry.first    = IDN_RETRY_W'(first);
    return c;
  endfunction

  function void sec(idn_tag_t tag, int sect, int slot, idn_sres_e res, int cbits);
    idn_sec_res_t r;
    r       = '0;
    r.tag   = tag;
    r.sect  = idn_sect_t'(sect);
    r.slot  = idn_slot_t'(slot);
    r.res   = res;
    r.cbits = IDN_CBITS_W'(cbits);
    env.sec_q.push_back(r);
  endfunction

  // A channel event of one tag; retry and idx name the attempt (interface chapter).
  function void ev(idn_ev_e e, idn_nop_e kind, idn_tag_t tag, bit retry, int idx);
    idn_op_ev_t x;
    x            = '0;
    x.ev         = e;
    x.kind       = kind;
    x.plane_mask = 2'b01;
    x.tag[0]     = tag;
    x.tag[1]     = tag;
    x.retry      = retry;
    x.retry_idx  = IDN_RETRY_W'(idx);
    env.ev_q.push_back(x);
  endfunction

  function void dev(idn_dma_ev_e e, idn_tag_t tag, int sect);
    idn_dma_ev_t x;
    x      = '0;
    x.ev   = e;
    x.tag  = tag;
    x.sect = idn_sect_t'(sect);
    env.dev_q.push_back(x);
  endfunction

  function void set_faddr(bit en);
    idn_ctl_t c;
    c = vif.ctl;
    c.opt[IDN_OPT_RETRY_FADDR].en = en;
    vif.ctl = c;
  endfunction

  task idle(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  // Inputs taken and the pipeline settled.
  task settle();
    int n;
    n = 0;
    while (!env.inputs_idle() && (n < WAIT_MAX)) begin
      idle(1);
      n++;
    end
    if (n == WAIT_MAX) begin
      fail($sformatf(
           "inputs not taken: %0d results, %0d events, %0d DMA events queued",
           env.sec_q.size(),
           env.ev_q.size(),
           env.dev_q.size()
           ));
    end
    idle(20);
  endtask

  // ---------------------------------------------------------------------------------------
  // Output queries
  // ---------------------------------------------------------------------------------------
  function int n_cpl(idn_tag_t tag);
    int n = 0;
    foreach (env.cpl_log[i]) if (env.cpl_log[i].d.tag == tag) n++;
    return n;
  endfunction

  function int n_rtr(idn_tag_t tag);
    int n = 0;
    foreach (env.rtr_log[i]) if (env.rtr_log[i].d.tag == tag) n++;
    return n;
  endfunction

  function int n_dlv(idn_tag_t tag, bit rel);
    int n = 0;
    foreach (env.dlv_log[i]) begin
      if ((env.dlv_log[i].d.tag == tag) && (env.dlv_log[i].d.stop_end == rel)) n++;
    end
    return n;
  endfunction

  function bit freed(int slot);
    foreach (env.free_log[i]) if (env.free_log[i].d.slot == idn_slot_t'(slot)) return 1'b1;
    return 1'b0;
  endfunction

  task wait_cpl(idn_tag_t tag, output rec_xfer#(idn_cpl_req_t) x);
    int n;
    n = 0;
    x = null;
    while ((n_cpl(
        tag
    ) == 0) && (n < WAIT_MAX)) begin
      idle(1);
      n++;
    end
    if (n_cpl(tag) == 0) begin
      fail($sformatf("no completion of tag %0d", tag));
      return;
    end
    foreach (env.cpl_log[i]) if (env.cpl_log[i].d.tag == tag) x = env.cpl_log[i];
  endtask

  task wait_rtr(idn_tag_t tag, int cnt, output idn_retry_req_t r);
    int n;
    n = 0;
    r = '0;
    while ((n_rtr(
        tag
    ) < cnt) && (n < WAIT_MAX)) begin
      idle(1);
      n++;
    end
    if (n_rtr(tag) < cnt) begin
      fail($sformatf("retry request %0d of tag %0d missing", cnt, tag));
      return;
    end
    n = 0;
    foreach (env.rtr_log[i]) begin
      if (env.rtr_log[i].d.tag == tag) begin
        n++;
        if (n == cnt) r = env.rtr_log[i].d;
      end
    end
  endtask

  task wait_rel(idn_tag_t tag, int cnt);
    int n;
    n = 0;
    while ((n_dlv(
        tag, 1'b1
    ) < cnt) && (n < WAIT_MAX)) begin
      idle(1);
      n++;
    end
    if (n_dlv(tag, 1'b1) < cnt) fail($sformatf("release %0d of tag %0d missing", cnt, tag));
  endtask

  task no_cpl(idn_tag_t tag, int cycles, string why);
    idle(cycles);
    if (n_cpl(tag) != 0) fail($sformatf("tag %0d completed %s", tag, why));
  endtask

  function void check_cpl(rec_xfer#(idn_cpl_req_t) x, idn_status_e st, idn_smask_t result,
                          int retries);
    if (x == null) return;
    check(x.d.status == st, $sformatf(
          "tag %0d: status %s, expected %s", x.d.tag, x.d.status.name(), st.name()));
    if (st != IDN_ST_AXI_ERR) begin
      check(x.d.result == result, $sformatf(
            "tag %0d: result %08h, expected %08h", x.d.tag, x.d.result, result));
    end
    check(x.d.retries == 8'(retries), $sformatf(
          "tag %0d: %0d retries, expected %0d", x.d.tag, x.d.retries, retries));
  endfunction

  // No delivery or release of the tag after its completion (recovery engine chapter,
  // Rules: a completion is pushed only when every delivery is resolved).
  function void check_after_cpl(idn_tag_t tag);
    longint unsigned c;
    c = 0;
    foreach (env.cpl_log[i]) if (env.cpl_log[i].d.tag == tag) c = env.cpl_log[i].cyc;
    foreach (env.dlv_log[i]) begin
      if ((env.dlv_log[i].d.tag == tag) && (c != 0) && (env.dlv_log[i].cyc >= c)) begin
        fail($sformatf(
             "tag %0d: delivery (release %0d, slot %0d) at cycle %0d after %s %0d",
             tag,
             env.dlv_log[i].d.stop_end,
             env.dlv_log[i].d.slot,
             env.dlv_log[i].cyc,
             "its completion at cycle",
             c
             ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------

  // A read's first delivery fails on AXI; the DMA reports AXI_ERR and DRAINED while two
  // deliveries are still queued in the engine (the DMA takes nothing). They reach the DMA
  // after DRAINED, followed by the release; the completion (AXI_ERR) waits for RELEASED.
  task t_drained();
    rec_xfer #(idn_cpl_req_t) x;
    idn_tag_t tag;
    int i_last;
    int i_rel;
    tag = 3;
    env.dlv_allow = 1;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 1, 'h7, 1'b0, 0, 0));
    sec(tag, 0, 10, IDN_SR_CLEAN, 0);
    sec(tag, 1, 11, IDN_SR_CORRECTED, 5);
    sec(tag, 2, 12, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(n_dlv(tag, 1'b0) == 1, $sformatf("%0d deliveries taken, expected 1", n_dlv(tag, 0)));
    dev(IDN_DEV_AXI_ERR, tag, 0);
    dev(IDN_DEV_DRAINED, tag, 0);
    settle();
    no_cpl(tag, 40, "while two of its deliveries are queued in the engine");
    env.dlv_allow = -1;
    wait_rel(tag, 1);
    idle(10);
    check(n_dlv(tag, 1'b0) == 3, $sformatf("%0d deliveries, expected 3", n_dlv(tag, 1'b0)));
    i_last = -1;
    i_rel  = -1;
    foreach (env.dlv_log[i]) begin
      if (env.dlv_log[i].d.tag != tag) continue;
      if (env.dlv_log[i].d.stop_end) i_rel = i;
      else i_last = i;
    end
    check(i_rel > i_last, "release before the last delivery of the tag");
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_AXI_ERR, '0, 0);
    idle(20);
    check_after_cpl(tag);
    check(n_dlv(tag, 1'b1) == 1, "more than one release");
  endtask

  // Retry feature address disabled in the middle of a retry. Case 1: the attempt's set
  // features completed (level changed): the attempt fails again, no further retry, a done
  // request asking for the restore, completion UNCORR with the failed mask after the
  // restore's end. Case 2: disabled before any set features: done request without restore
  // and completion at once.
  task t_faddr_clear();
    rec_xfer #(idn_cpl_req_t) x;
    idn_retry_req_t r;
    idn_tag_t tag;
    tag = 5;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 2, 'h3, 1'b1, 3, 4));
    sec(tag, 0, 20, IDN_SR_CLEAN, 0);
    sec(tag, 1, 21, IDN_SR_UNC_CRC, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    wait_rtr(tag, 1, r);
    check(!r.done && (r.sect_mask == 'h2) && (r.retry_idx == 4), $sformatf(
          "retry request done %0d mask %08h entry %0d, expected 0, 2, 4",
          r.done,
          r.sect_mask,
          r.retry_idx
          ));
    dev(IDN_DEV_DELIVERED, tag, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, 4);
    settle();
    check(freed(21), "slot of the uncorrectable sector not freed");
    set_faddr(1'b0);
    sec(tag, 1, 22, IDN_SR_UNC_DEG, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b1, 4);
    ev(IDN_EV_OP_DONE, IDN_NOP_READ, tag, 1'b1, 4);
    wait_rtr(tag, 2, r);
    check(r.done && r.restore, $sformatf(
          "second request done %0d restore %0d, expected 1, 1", r.done, r.restore));
    no_cpl(tag, 40, "before the restore ended");
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, int'(r.retry_idx));
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_UNCORR, 'h2, 1);
    check(freed(22), "slot of the failed re-read sector not freed");
    check(n_rtr(tag) == 2, "more than two retry requests");
    // Case 2.
    set_faddr(1'b1);
    tag = 6;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 2, 'h1, 1'b1, 3, 0));
    sec(tag, 0, 23, IDN_SR_UNC_CRC, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    wait_rtr(tag, 1, r);
    set_faddr(1'b0);
    sec(tag, 0, 24, IDN_SR_UNC_CRC, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b1, 0);
    wait_rtr(tag, 2, r);
    check(r.done && !r.restore, $sformatf("done request restore %0d, expected 0", r.restore));
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_UNCORR, 'h1, 1);
    set_faddr(1'b1);
  endtask

  // A late OP_DONE and DATA_DONE of the first read, after the retry request: the retry
  // attempt's data is not out until its own DATA_DONE, so its good sector does not end it.
  task t_stale();
    rec_xfer #(idn_cpl_req_t) x;
    idn_retry_req_t r;
    idn_tag_t tag;
    tag = 7;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 3, 'h3, 1'b1, 2, 8));
    sec(tag, 0, 30, IDN_SR_CLEAN, 0);
    sec(tag, 1, 31, IDN_SR_UNC_ROOTS, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    wait_rtr(tag, 1, r);
    check(!r.done && (r.sect_mask == 'h2) && (r.retry_idx == 8), "first retry request");
    dev(IDN_DEV_DELIVERED, tag, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_READ, tag, 1'b0, 0);  // late, of the first read
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);  // repeated, of the first read
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, 8);
    sec(tag, 1, 32, IDN_SR_CORRECTED, 7);
    settle();
    dev(IDN_DEV_DELIVERED, tag, 1);
    settle();
    check(n_rtr(tag) == 1, "a request before the attempt's data was out");
    no_cpl(tag, 40, "before the retry attempt's DATA_DONE");
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b1, 8);
    wait_rtr(tag, 2, r);
    check(r.done && r.restore, "done request with restore");
    no_cpl(tag, 30, "before the restore ended");
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, int'(r.retry_idx));
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_OK, '0, 1);
    if (x != null) begin
      check((x.d.tot_cbits == 7) && (x.d.max_cbits == 7), "corrected bits");
    end
  endtask

  // SLVERR on the delivery of a retry attempt's sector: the other sector of the attempt is
  // freed, not delivered; no further retry; the done request restores the level; a release
  // follows the last delivery; completion AXI_ERR after RELEASED and the restore's end. The
  // die then serves the next command.
  task t_axi_retry();
    rec_xfer #(idn_cpl_req_t) x;
    idn_retry_req_t r;
    idn_tag_t tag;
    tag = 9;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 4, 'h7, 1'b1, 3, 2));
    sec(tag, 0, 40, IDN_SR_CLEAN, 0);
    sec(tag, 1, 41, IDN_SR_UNC_CRC, 0);
    sec(tag, 2, 42, IDN_SR_UNC_DEG, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    wait_rtr(tag, 1, r);
    check(!r.done && (r.sect_mask == 'h6) && (r.retry_idx == 2), "first retry request");
    dev(IDN_DEV_DELIVERED, tag, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, 2);
    sec(tag, 1, 43, IDN_SR_CLEAN, 0);
    settle();
    check(n_dlv(tag, 1'b0) == 2, "retry attempt's first sector not delivered");
    dev(IDN_DEV_AXI_ERR, tag, 1);
    settle();
    sec(tag, 2, 44, IDN_SR_CORRECTED, 3);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b1, 2);
    ev(IDN_EV_OP_DONE, IDN_NOP_READ, tag, 1'b1, 2);
    wait_rtr(tag, 2, r);
    check(r.done && r.restore, "done request with restore after the AXI error");
    wait_rel(tag, 1);
    settle();
    check(freed(44), "sector of the stopped attempt not freed");
    check(n_dlv(tag, 1'b0) == 2, "a delivery after the AXI error");
    dev(IDN_DEV_DRAINED, tag, 0);
    dev(IDN_DEV_RELEASED, tag, 0);
    no_cpl(tag, 40, "before the restore ended");
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, int'(r.retry_idx));
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_AXI_ERR, '0, 1);
    check(n_rtr(tag) == 2, "more than two retry requests");
    idle(10);
    check_after_cpl(tag);
    // The next command of the die.
    tag = 10;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 4, 'h1, 1'b1, 3, 2));
    sec(tag, 0, 45, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    dev(IDN_DEV_DELIVERED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_OK, '0, 0);
    check(n_rtr(tag) == 0, "retry request for a clean read");
  endtask

  // A program aborted while it waits for its slots: the DMA fetches nothing and reports
  // DRAINED, the scheduler cuts it; the engine releases the tag and completes ABORTED after
  // RELEASED. An abort of a tag with no command owes nothing: no release, no completion (the
  // DMA's stop state of the tag ends when the tag's next command is accepted).
  task t_abort_prog();
    rec_xfer #(idn_cpl_req_t) x;
    idn_tag_t tag;
    tag = 11;
    env.cmd(mk_cmd(IDN_NOP_PROGRAM, tag, 5, 'h3, 1'b0, 0, 0));
    idle(5);
    env.abort(tag);
    settle();
    dev(IDN_DEV_DRAINED, tag, 0);
    ev(IDN_EV_CUT, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    wait_rel(tag, 1);
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check(n_dlv(tag, 1'b0) == 0, "a delivery of a program");
    tag = 12;
    env.abort(tag);
    settle();
    no_cpl(tag, 40, "without a command");
    check(n_dlv(tag, 1'b1) == 0, "a release for the abort of an idle tag (it needs none)");
  endtask

  function int n_free(int slot);
    int n = 0;
    foreach (env.free_log[i]) if (env.free_log[i].d.slot == idn_slot_t'(slot)) n++;
    return n;
  endfunction

  // Every slot in slots is freed by the engine exactly once; no slot in dma_slots (freed by
  // the DMA after its delivery) is freed by the engine.
  function void check_frees(string when, int slots[$], int dma_slots[$]);
    foreach (slots[i])
    check(n_free(slots[i]) == 1, $sformatf(
          "%s: slot %0d freed %0d times, expected once", when, slots[i], n_free(slots[i])));
    foreach (dma_slots[i])
    check(n_free(dma_slots[i]) == 0, $sformatf(
          "%s: delivered slot %0d freed by the engine", when, dma_slots[i]));
  endfunction

  // The command after an abort on the same tag: its results are its own (the aborted
  // command's results were all taken before the aborted completion).
  task reuse(idn_tag_t tag, int die, int slot);
    rec_xfer #(idn_cpl_req_t) x;
    int c0;
    c0 = n_cpl(tag);
    env.cmd(mk_cmd(IDN_NOP_READ, tag, die, 'h3, 1'b0, 0, 0));
    sec(tag, 0, slot, IDN_SR_CLEAN, 0);
    sec(tag, 1, slot + 1, IDN_SR_CORRECTED, 2);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(n_dlv(tag, 1'b0) >= 2, "the reused tag's sectors not delivered");
    dev(IDN_DEV_DELIVERED, tag, 0);
    dev(IDN_DEV_DELIVERED, tag, 1);
    settle();
    check(n_cpl(tag) == c0 + 1, "no completion of the reused tag");
    x = env.cpl_log[$];
    check_cpl(x, IDN_ST_OK, '0, 0);
  endtask

  // A read aborted at the three points of the architecture's abort rule. Each ends in one
  // ABORTED completion after RELEASED and after the last sector result of the command
  // (cut and discarded sectors come as DROPPED), every slot of the read freed exactly once
  // (by the engine, or by the DMA for a delivered sector), no delivery after the abort, and
  // a later command of the tag served normally.
  task t_abort_read();
    rec_xfer #(idn_cpl_req_t) x;
    idn_tag_t tag;
    int n0;
    // 1. The channel streams the page out: sector 0 decoded and delivered, the abort cuts
    //    sector 1 and discards 2 and 3; the data output ends (DATA_DONE) before their
    //    results, which the codec reports DROPPED.
    tag = 13;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 6, 'hf, 1'b0, 0, 0));
    sec(tag, 0, 50, IDN_SR_CLEAN, 0);
    settle();
    check(n_dlv(tag, 1'b0) == 1, "sector 0 not delivered before the abort");
    env.abort(tag);
    settle();
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    sec(tag, 1, 51, IDN_SR_DROPPED, 0);
    sec(tag, 2, 52, IDN_SR_DROPPED, 0);
    settle();
    no_cpl(tag, 40, "with a sector of the read still in the codec");
    check(n_dlv(tag, 1'b1) == 0, "release before the last sector result");
    dev(IDN_DEV_DRAINED, tag, 0);
    sec(tag, 3, 53, IDN_SR_DROPPED, 0);
    wait_rel(tag, 1);
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check(n_dlv(tag, 1'b0) == 1, "a delivery after the abort");
    check_frees("abort while streaming", '{51, 52, 53}, '{50});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 6, 54);
    // 2. The codec holds the sectors: the data is out, the abort comes before any result;
    //    the results (decoded or not) come after it and are freed; the completion waits
    //    for the last one although the data output ended before the abort.
    tag = 14;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 7, 'h7, 1'b0, 0, 0));
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    sec(tag, 0, 60, IDN_SR_CORRECTED, 4);
    sec(tag, 2, 62, IDN_SR_UNC_CRC, 0);
    settle();
    dev(IDN_DEV_DRAINED, tag, 0);
    no_cpl(tag, 60, "with a sector of the read still in the codec");
    check(n_dlv(tag, 1'b1) == 0, "release before the last sector result");
    sec(tag, 1, 61, IDN_SR_CLEAN, 0);
    wait_rel(tag, 1);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check(n_dlv(tag, 1'b0) == 0, "a delivery of a sector decoded after the abort");
    check_frees("abort while the codec holds the sectors", '{60, 61, 62}, '{});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 7, 63);
    // 3. The DMA writes the data: every sector delivered (the outcome is decided), one
    //    acknowledged; the abort stops the others in the DMA, which frees their slots; the
    //    release follows, the completion is ABORTED after RELEASED.
    tag = 15;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 8, 'h3, 1'b0, 0, 0));
    sec(tag, 0, 70, IDN_SR_CLEAN, 0);
    sec(tag, 1, 71, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    dev(IDN_DEV_DELIVERED, tag, 0);
    settle();
    n0 = n_cpl(tag);
    env.abort(tag);
    wait_rel(tag, 1);
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_DRAINED, tag, 0);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check(n_cpl(tag) == n0 + 1, "not exactly one completion");
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check(n_dlv(tag, 1'b0) == 2, "deliveries of the read");
    check_frees("abort while the DMA writes", '{}, '{70, 71});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 8, 72);
  endtask

  // ---------------------------------------------------------------------------------------
  // Timeouts of a read (recovery engine chapter, Rules: TIMEOUT of a read)
  // ---------------------------------------------------------------------------------------

  // One decode job of the tag accepted on channel ch (a sector landed), as the codec's input
  // handshake shows it.
  task land(idn_tag_t tag, int sect, int slot, int ch);
    idn_dec_job_t j;
    j      = '0;
    j.tag  = tag;
    j.sect = idn_sect_t'(sect);
    j.slot = idn_slot_t'(slot);
    @(negedge vif.clk);
    vif.dec_job[ch]  = j;
    vif.dec_land[ch] = 1'b1;
    @(negedge vif.clk);
    vif.dec_land[ch] = 1'b0;
  endtask

  // A read times out after its data output began. Case 1: two sectors landed (one decoded
  // and delivered before the TIMEOUT), no DATA_DONE: the completion waits for the results of
  // the other three (one decoded after the TIMEOUT, two DROPPED) and for the DELIVERED of
  // the delivered one; the late good sector is freed, not delivered. Case 2: the data output
  // ended (DATA_DONE) before the TIMEOUT of the attempt's OP_DONE wait, no landing seen by
  // the snoop, the results still in the codec: the completion waits for them likewise. Each
  // completes TIMEOUT with one error log event, every slot freed once, and a new read of the
  // tag then completes OK with its own results.
  task t_tmo_data();
    rec_xfer #(idn_cpl_req_t) x;
    idn_tag_t tag;
    tag = 2;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 3, 'hf, 1'b0, 0, 0));
    land(tag, 0, 30, 0);
    land(tag, 1, 31, 1);
    sec(tag, 0, 30, IDN_SR_CLEAN, 0);
    settle();
    check(n_dlv(tag, 1'b0) == 1, "sector 0 not delivered before the timeout");
    ev(IDN_EV_TIMEOUT, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(env.n_err == 1, $sformatf("%0d error log events, expected 1", env.n_err));
    no_cpl(tag, 40, "after a TIMEOUT with four sectors still to come");
    sec(tag, 1, 31, IDN_SR_CORRECTED, 3);
    sec(tag, 2, 32, IDN_SR_DROPPED, 0);
    settle();
    no_cpl(tag, 40, "with a sector result still to come");
    dev(IDN_DEV_DELIVERED, tag, 0);
    settle();
    no_cpl(tag, 40, "with a sector result still to come (after DELIVERED)");
    sec(tag, 3, 33, IDN_SR_DROPPED, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_TIMEOUT, '0, 0);
    check(n_dlv(tag, 1'b0) == 1, "a delivery after the timeout");
    check(n_dlv(tag, 1'b1) == 0, "a release of a command that was not stopped");
    check_frees("timeout after landing", '{31, 32, 33}, '{30});
    idle(10);
    check_after_cpl(tag);
    check(n_cpl(tag) == 1, "not exactly one completion");
    reuse(tag, 3, 34);
    // 2. DATA_DONE before the TIMEOUT; nothing landed is seen by the snoop.
    tag = 4;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 4, 'h3, 1'b0, 0, 0));
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    ev(IDN_EV_TIMEOUT, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(env.n_err == 2, $sformatf("%0d error log events, expected 2", env.n_err));
    no_cpl(tag, 40, "after DATA_DONE and TIMEOUT with both results to come");
    sec(tag, 0, 40, IDN_SR_CLEAN, 0);
    settle();
    no_cpl(tag, 40, "with a sector result still to come");
    sec(tag, 1, 41, IDN_SR_UNC_CRC, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_TIMEOUT, '0, 0);
    check(n_dlv(tag, 1'b0) == 0, "a delivery after the timeout");
    check_frees("timeout after DATA_DONE", '{40, 41}, '{});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 4, 42);
  endtask

  // A read times out after its data output began and is aborted. Case 1: abort after the
  // TIMEOUT: no release before the last result, completion TIMEOUT after RELEASED. Case 2:
  // abort before the TIMEOUT with a delivery sent and not acknowledged (the DMA stops it):
  // completion ABORTED after the last result and RELEASED. Case 3: an AXI error on the first
  // delivery while the second is still in the engine's delivery FIFO when DRAINED arrives:
  // the second reaches the DMA after DRAINED, the release follows it, the completion
  // (AXI_ERR) comes after RELEASED and after the last result.
  task t_tmo_abort();
    rec_xfer #(idn_cpl_req_t) x;
    idn_tag_t tag;
    int i_last;
    int i_rel;
    // 1. TIMEOUT, then the abort, then the results.
    tag = 9;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 5, 'h7, 1'b0, 0, 0));
    land(tag, 0, 50, 1);
    ev(IDN_EV_TIMEOUT, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    no_cpl(tag, 40, "after TIMEOUT and abort with three results to come");
    sec(tag, 0, 50, IDN_SR_CORRECTED, 2);
    sec(tag, 1, 51, IDN_SR_DROPPED, 0);
    settle();
    check(n_dlv(tag, 1'b1) == 0, "release before the last sector result");
    no_cpl(tag, 40, "with a sector result still to come");
    sec(tag, 2, 52, IDN_SR_DROPPED, 0);
    wait_rel(tag, 1);
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_DRAINED, tag, 0);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_TIMEOUT, '0, 0);
    check(n_dlv(tag, 1'b0) == 0, "a delivery after the timeout");
    check_frees("timeout then abort", '{50, 51, 52}, '{});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 5, 53);
    // 2. Abort (a delivery not acknowledged), then the TIMEOUT, then the results.
    tag = 10;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 6, 'h3, 1'b0, 0, 0));
    land(tag, 0, 60, 0);
    land(tag, 1, 61, 0);
    sec(tag, 0, 60, IDN_SR_CLEAN, 0);
    settle();
    check(n_dlv(tag, 1'b0) == 1, "sector 0 not delivered before the abort");
    env.abort(tag);
    settle();
    ev(IDN_EV_TIMEOUT, IDN_NOP_READ, tag, 1'b0, 0);
    dev(IDN_DEV_DRAINED, tag, 0);
    settle();
    no_cpl(tag, 40, "with a sector result still to come");
    check(n_dlv(tag, 1'b1) == 0, "release before the last sector result");
    sec(tag, 1, 61, IDN_SR_DROPPED, 0);
    wait_rel(tag, 1);
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check(n_dlv(tag, 1'b0) == 1, "a delivery after the abort");
    check_frees("abort then timeout", '{61}, '{60});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 6, 62);
    // 3. AXI error with a delivery still in the engine's FIFO when DRAINED arrives.
    tag = 12;
    env.dlv_allow = 1;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 7, 'h7, 1'b0, 0, 0));
    land(tag, 0, 70, 1);
    land(tag, 1, 71, 1);
    sec(tag, 0, 70, IDN_SR_CLEAN, 0);
    sec(tag, 1, 71, IDN_SR_CLEAN, 0);
    settle();
    check(n_dlv(tag, 1'b0) == 1, $sformatf("%0d deliveries taken, expected 1", n_dlv(tag, 0)));
    ev(IDN_EV_TIMEOUT, IDN_NOP_READ, tag, 1'b0, 0);
    dev(IDN_DEV_AXI_ERR, tag, 0);
    dev(IDN_DEV_DRAINED, tag, 0);
    settle();
    sec(tag, 2, 72, IDN_SR_DROPPED, 0);
    settle();
    no_cpl(tag, 40, "while a delivery is queued in the engine");
    check(n_dlv(tag, 1'b1) == 0, "release while a delivery is queued in the engine");
    env.dlv_allow = -1;
    wait_rel(tag, 1);
    idle(10);
    check(n_dlv(tag, 1'b0) == 2, $sformatf("%0d deliveries, expected 2", n_dlv(tag, 1'b0)));
    i_last = -1;
    i_rel  = -1;
    foreach (env.dlv_log[i]) begin
      if (env.dlv_log[i].d.tag != tag) continue;
      if (env.dlv_log[i].d.stop_end) i_rel = i;
      else i_last = i;
    end
    check(i_rel > i_last, "release before the last delivery of the tag");
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_AXI_ERR, '0, 0);
    check_frees("timeout and AXI error", '{72}, '{70, 71});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 7, 73);
  endtask

  // A read times out before any of its data came out: it completes TIMEOUT at once (no
  // result will come). Case 2: a retry attempt times out in its busy phase after the first
  // read's sectors landed: the landings of the first attempt do not count for the retry,
  // so it completes at once too (after the DELIVERED of the first read's good sector).
  task t_tmo_nodata();
    rec_xfer #(idn_cpl_req_t) x;
    idn_retry_req_t r;
    idn_tag_t tag;
    tag = 6;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 8, 'h3, 1'b0, 0, 0));
    ev(IDN_EV_TIMEOUT, IDN_NOP_READ, tag, 1'b0, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_TIMEOUT, '0, 0);
    settle();
    check(env.n_err == 1, $sformatf("%0d error log events, expected 1", env.n_err));
    check(env.free_log.size() == 0, "a slot freed for a read whose data never came out");
    check(n_dlv(tag, 1'b0) == 0, "a delivery of a timed-out read");
    reuse(tag, 8, 80);
    // 2. Retry attempt times out before its data.
    tag = 7;
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 9, 'h3, 1'b1, 3, 2));
    land(tag, 0, 82, 0);
    land(tag, 1, 83, 1);
    sec(tag, 0, 82, IDN_SR_CLEAN, 0);
    sec(tag, 1, 83, IDN_SR_UNC_CRC, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    wait_rtr(tag, 1, r);
    check(r.sect_mask == idn_smask_t'('h2), $sformatf("retry mask %08h", r.sect_mask));
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, 2);
    ev(IDN_EV_TIMEOUT, IDN_NOP_READ, tag, 1'b1, 2);
    settle();
    no_cpl(tag, 40, "before the DELIVERED of its delivered sector");
    dev(IDN_DEV_DELIVERED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_TIMEOUT, '0, 1);
    check(n_rtr(tag) == 1, "a done request after the timeout (the channel reset restores)");
    check_frees("retry attempt timeout", '{83}, '{82});
    idle(10);
    check_after_cpl(tag);
    reuse(tag, 9, 84);
  endtask

  // Drives the command snoop in the first cycle after the tag's next completion is taken
  // (the completion is logged at the clock edge of its handshake; the command is driven
  // before the next edge). Returns the cycle of that handshake.
  task repost_at_cpl(idn_tag_t tag, int c0, idn_cmd_t c, output longint unsigned cyc);
    int n;
    n = 0;
    while ((n_cpl(
        tag
    ) == c0) && (n < WAIT_MAX)) begin
      @(negedge vif.clk);
      n++;
    end
    cyc = 0;
    if (n_cpl(tag) == c0) begin
      fail($sformatf("no completion of tag %0d to repost at", tag));
      return;
    end
    foreach (env.cpl_log[i]) if (env.cpl_log[i].d.tag == tag) cyc = env.cpl_log[i].cyc;
    vif.cmd       = c;
    vif.cmd_valid = 1'b1;
    @(negedge vif.clk);
    vif.cmd_valid = 1'b0;
  endtask

  // Recovery engine chapter, Completion order. Part 1, three times on one tag (dies 1, 2, 3):
  // a read fails, is retried, the retry feature address is disabled before the attempt's set
  // features, and the re-read fails: the done request has no restore and the command's
  // outcome is decided in the same pass. The scheduler's port does not take the done request
  // for 40 cycles: the completion must not be presented in that time, nor before the port
  // takes the request. The next read of the tag (next die) is snooped in the cycle after the
  // completion's handshake. Each completes UNCORR with its own failed mask and one retry;
  // a last read, snooped at once too, completes OK. Part 2, abort order: an abort of an idle
  // tag in the cycle of a command of another tag, and a read of the idle tag snooped in the
  // next cycle (behind the other command, ahead of nothing): the abort is taken first, so
  // the read is not aborted (delivered, no release, OK). A read snooped in the cycle of an
  // abort of its tag is aborted by it: no delivery, release, ABORTED after RELEASED.
  task t_tag_reuse();
    rec_xfer #(idn_cpl_req_t) x;
    idn_retry_req_t r;
    idn_tag_t tag, ta, tu, tb;
    idn_cmd_t c;
    longint unsigned rcyc, ccyc;
    int c0, i0;
    // Tags and dies within the boot configuration (16 tags, 4 dies).
    tag = 4;
    c   = mk_cmd(IDN_NOP_READ, tag, 1, 'h1, 1'b1, 3, 0);
    env.cmd(c);
    for (int k = 0; k < 3; k++) begin
      int sl = 100 + 4 * k;
      set_faddr(1'b1);
      sec(tag, 0, sl, IDN_SR_UNC_CRC, 0);
      ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
      wait_rtr(tag, 2 * k + 1, r);
      check(!r.done && (r.sect_mask == 'h1), $sformatf("retry request %0d of tag %0d", k, tag));
      set_faddr(1'b0);
      env.rtr_allow = 0;
      i0 = env.cpl_seen.size();
      c0 = n_cpl(tag);
      sec(tag, 0, sl + 1, IDN_SR_UNC_DEG, 0);
      ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b1, 0);
      idle(40);
      check(n_rtr(tag) == 2 * k + 1, "done request taken while the port was held");
      for (int i = i0; i < env.cpl_seen.size(); i++) begin
        check(env.cpl_seen[i].d != tag, $sformatf(
              "completion of tag %0d presented at cycle %0d before the port took its done request",
              tag,
              env.cpl_seen[i].cyc
              ));
      end
      i0 = env.cpl_seen.size();
      env.rtr_allow = -1;
      wait_rtr(tag, 2 * k + 2, r);
      check(r.done && !r.restore, $sformatf(
            "done request %0d: done %0d restore %0d, expected 1, 0", k, r.done, r.restore));
      rcyc = env.rtr_log[$].cyc;
      foreach (env.rtr_log[i]) if (env.rtr_log[i].d.tag == tag) rcyc = env.rtr_log[i].cyc;
      // The next command of the tag at once: another die, or a last read without a retry.
      c = (k < 2) ? mk_cmd(IDN_NOP_READ, tag, 2 + k, 'h1, 1'b1, 3, 0) :
          mk_cmd(IDN_NOP_READ, tag, 0, 'h1, 1'b0, 0, 0);
      repost_at_cpl(tag, c0, c, ccyc);
      for (int i = i0; i < env.cpl_seen.size(); i++) begin
        if ((env.cpl_seen[i].d == tag) && (env.cpl_seen[i].cyc <= rcyc)) begin
          fail($sformatf(
               "completion of tag %0d presented at cycle %0d, its done request %s %0d",
               tag,
               env.cpl_seen[i].cyc,
               "was taken at cycle",
               rcyc
               ));
        end
      end
      check(ccyc > rcyc, "completion taken before the done request");
      x = env.cpl_log[$];
      foreach (env.cpl_log[i]) if (env.cpl_log[i].d.tag == tag) x = env.cpl_log[i];
      check_cpl(x, IDN_ST_UNCORR, 'h1, 1);
      check(freed(sl) && freed(sl + 1), "slots of the failed sectors not freed");
    end
    set_faddr(1'b1);
    c0 = n_cpl(tag);
    sec(tag, 0, 120, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(n_dlv(tag, 1'b0) == 1, "the reposted read's sector not delivered");
    dev(IDN_DEV_DELIVERED, tag, 0);
    settle();
    check(n_cpl(tag) == c0 + 1, "no completion of the last reposted read");
    x = env.cpl_log[$];
    check_cpl(x, IDN_ST_OK, '0, 0);
    check(n_rtr(tag) == 6, $sformatf("%0d retry requests, expected 6", n_rtr(tag)));
    // Part 2.
    ta = 5;
    tu = 6;
    tb = 7;
    @(negedge vif.clk);
    vif.cmd         = mk_cmd(IDN_NOP_PROGRAM, tu, 1, 'h1, 1'b0, 0, 0);
    vif.cmd_valid   = 1'b1;
    vif.abort_valid = 1'b1;
    vif.abort_tag   = ta;
    @(negedge vif.clk);
    vif.cmd         = mk_cmd(IDN_NOP_READ, ta, 2, 'h3, 1'b0, 0, 0);
    vif.abort_valid = 1'b0;
    @(negedge vif.clk);
    vif.cmd_valid = 1'b0;
    sec(ta, 0, 121, IDN_SR_CLEAN, 0);
    sec(ta, 1, 122, IDN_SR_CORRECTED, 1);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, ta, 1'b0, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_PROGRAM, tu, 1'b0, 0);
    settle();
    check(
        n_dlv(ta, 1'b0) == 2, $sformatf(
        "read snooped after the abort of its idle tag: %0d deliveries, expected 2", n_dlv(ta, 1'b0)
        ));
    check(n_dlv(ta, 1'b1) == 0, "a release of the read snooped after the abort");
    dev(IDN_DEV_DELIVERED, ta, 0);
    dev(IDN_DEV_DELIVERED, ta, 1);
    wait_cpl(ta, x);
    check_cpl(x, IDN_ST_OK, '0, 0);
    wait_cpl(tu, x);
    check_cpl(x, IDN_ST_OK, '0, 0);
    // The same cycle: the abort applies to the command.
    @(negedge vif.clk);
    vif.cmd         = mk_cmd(IDN_NOP_READ, tb, 3, 'h1, 1'b0, 0, 0);
    vif.cmd_valid   = 1'b1;
    vif.abort_valid = 1'b1;
    vif.abort_tag   = tb;
    @(negedge vif.clk);
    vif.cmd_valid   = 1'b0;
    vif.abort_valid = 1'b0;
    sec(tb, 0, 123, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tb, 1'b0, 0);
    wait_rel(tb, 1);
    check(n_dlv(tb, 1'b0) == 0, "a delivery of a read aborted in its snoop cycle");
    check(freed(123), "slot of the aborted read not freed");
    no_cpl(tb, 30, "before RELEASED");
    dev(IDN_DEV_RELEASED, tb, 0);
    wait_cpl(tb, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    idle(10);
    check_after_cpl(tb);
  endtask

  // ---------------------------------------------------------------------------------------
  // ---------------------------------------------------------------------------------------
  // XOR: final-sector mark and poison
  // ---------------------------------------------------------------------------------------
  function int n_xlast(idn_tag_t tag);
    int n = 0;
    foreach (env.dlv_log[i]) if (env.dlv_log[i].d.tag == tag && env.dlv_log[i].d.xlast) n++;
    return n;
  endfunction

  // The last delivery of the tag (not a release) carries xlast.
  function bit last_dlv_xlast(idn_tag_t tag);
    for (int i = env.dlv_log.size() - 1; i >= 0; i--) begin
      if (env.dlv_log[i].d.tag == tag && !env.dlv_log[i].d.stop_end) return env.dlv_log[i].d.xlast;
    end
    return 0;
  endfunction

  // exp_n outcomes since n0; for one: its context, cancel and poison (clean low), done set.
  function void check_poison(int n0, int exp_n, int ctx, bit cancel, bit psn, string what);
    check(env.xp_log.size() == n0 + exp_n, $sformatf(
          "%s: %0d outcomes, %0d expected", what, env.xp_log.size() - n0, exp_n));
    if (exp_n == 1 && env.xp_log.size() == n0 + 1) begin
      idn_xor_poison_t p;
      p = env.xp_log[n0].d;
      check((32'(p.ctx) == ctx) && (p.cancel == cancel) && p.done && (p.clean == !psn), $sformatf(
            "%s: outcome of context %0d cancel %0d done %0d clean %0d",
            what,
            p.ctx,
            p.cancel,
            p.done,
            p.clean
            ));
    end
  endfunction

  task t_xor();
    rec_xfer #(idn_cpl_req_t) x;
    idn_retry_req_t r;
    idn_cmd_t c;
    idn_tag_t tag;
    int n0;
    int ctx;
    ctx = (idn_xor_ctxs(CFG) > 1) ? 2 : 0;
    // 1. Accumulate (xop 1), three clean sectors: the third delivery is the final sector.
    tag = 1;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_READ, tag, 1, 'h7, 1'b0, 0, 0);
    c.feat_addr = 8'(32'h04 | ctx);
    env.cmd(c);
    sec(tag, 1, 70, IDN_SR_CLEAN, 0);
    sec(tag, 0, 71, IDN_SR_CORRECTED, 2);
    settle();
    check(n_xlast(tag) == 0, "final sector marked with a sector unresolved");
    sec(tag, 2, 72, IDN_SR_ERASED, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(n_xlast(tag) == 1 && last_dlv_xlast(tag), "final sector not marked on the last delivery");
    for (int s = 0; s < 3; s++) dev(IDN_DEV_DELIVERED, tag, s);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_OK, '0, 0);
    check_poison(n0, 1, ctx, 1'b0, 1'b0, "accumulate that ended OK");
    // 2. Accumulate-only (xop 2) with clear, one sector uncorrectable, no retry: no final
    //    sector; UNCORR; poison with cancel.
    tag = 2;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_READ, tag, 2, 'h3, 1'b0, 0, 0);
    c.feat_addr = 8'(32'h88 | ctx);
    env.cmd(c);
    sec(tag, 1, 73, IDN_SR_UNC_ROOTS, 0);
    sec(tag, 0, 74, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    dev(IDN_DEV_DELIVERED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_UNCORR, 'h2, 0);
    check(n_xlast(tag) == 0, "final sector marked on an uncorrectable read");
    check_poison(n0, 1, ctx, 1'b1, 1'b1, "uncorrectable accumulate after a delivery");
    // 3. Accumulate with a retry: the corrected retry sector is the final one.
    tag = 3;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_READ, tag, 3, 'h3, 1'b1, 2, 4);
    c.feat_addr = 8'(32'h04 | ctx);
    env.cmd(c);
    sec(tag, 0, 75, IDN_SR_CLEAN, 0);
    sec(tag, 1, 76, IDN_SR_UNC_CRC, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    wait_rtr(tag, 1, r);
    check(n_xlast(tag) == 0, "final sector marked before the retry");
    dev(IDN_DEV_DELIVERED, tag, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, 4);
    sec(tag, 1, 77, IDN_SR_CORRECTED, 3);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b1, 4);
    wait_rtr(tag, 2, r);
    check(n_xlast(tag) == 1 && last_dlv_xlast(tag), "retry's sector not the final one");
    dev(IDN_DEV_DELIVERED, tag, 1);
    ev(IDN_EV_OP_DONE, IDN_NOP_SET_FEAT, tag, 1'b0, int'(r.retry_idx));
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_OK, '0, 1);
    check_poison(n0, 1, ctx, 1'b0, 1'b0, "accumulate corrected by a retry");
    // 4. A read without XOR control: no mark, no poison (uncorrectable).
    tag = 4;
    n0  = env.xp_log.size();
    env.cmd(mk_cmd(IDN_NOP_READ, tag, 4, 'h3, 1'b0, 0, 0));
    sec(tag, 0, 78, IDN_SR_CLEAN, 0);
    sec(tag, 1, 79, IDN_SR_UNC_DEG, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    dev(IDN_DEV_DELIVERED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_UNCORR, 'h2, 0);
    check(n_xlast(tag) == 0, "final sector marked without XOR control");
    check_poison(n0, 0, ctx, 1'b0, 1'b0, "read without XOR control");
    // 5. Accumulate aborted with the codec holding its sectors: ABORTED, nothing delivered:
    //    poison with cancel.
    tag = 5;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_READ, tag, 5, 'h3, 1'b0, 0, 0);
    c.feat_addr = 8'(32'h04 | ctx);
    env.cmd(c);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    sec(tag, 0, 80, IDN_SR_DROPPED, 0);
    sec(tag, 1, 81, IDN_SR_DROPPED, 0);
    dev(IDN_DEV_DRAINED, tag, 0);
    wait_rel(tag, 1);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check_poison(n0, 1, ctx, 1'b1, 1'b1, "aborted accumulate, nothing delivered");
    // 6. AXI error on the final sector's delivery: AXI_ERR, poison without cancel (the DMA
    //    cancels an entry that ends without its last word).
    tag = 6;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_READ, tag, 6, 'h1, 1'b0, 0, 0);
    c.feat_addr = 8'(32'h04 | ctx);
    env.cmd(c);
    sec(tag, 0, 82, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(n_xlast(tag) == 1, "single sector not the final one");
    dev(IDN_DEV_AXI_ERR, tag, 0);
    dev(IDN_DEV_DRAINED, tag, 0);
    wait_rel(tag, 1);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_AXI_ERR, '0, 0);
    check_poison(n0, 1, ctx, 1'b0, 1'b1, "accumulate with an AXI error after its final sector");
    // 7. Aborted after its final sector's delivery was sent, before it was acknowledged:
    //    ABORTED, its words may be in the context: poison without cancel.
    tag = 7;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_READ, tag, 7, 'h1, 1'b0, 0, 0);
    c.feat_addr = 8'(32'h04 | ctx);
    env.cmd(c);
    sec(tag, 0, 83, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
    check(n_xlast(tag) == 1, "single sector not the final one");
    env.abort(tag);
    settle();
    dev(IDN_DEV_DRAINED, tag, 0);
    wait_rel(tag, 1);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check_poison(n0, 1, ctx, 1'b0, 1'b1, "accumulate aborted after its final sector");
    // 8. Accumulating program aborted after its fetch (PROG_READY: every word in the
    //    context), cut while queued: ABORTED, poison without cancel.
    tag = 8;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_PROGRAM, tag, 8, 'h3, 1'b0, 0, 0);
    c.feat_addr = 8'(32'h04 | ctx);
    env.cmd(c);
    dev(IDN_DEV_PROG_READY, tag, 0);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    wait_rel(tag, 1);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check_poison(n0, 1, ctx, 1'b0, 1'b1, "accumulating program aborted after its fetch");
    // 9. Accumulating program cut while queued, before the DMA took its fetch (neither
    //    PROG_READY nor DRAINED, no word): ABORTED, poison with cancel.
    tag = 9;
    n0 = env.xp_log.size();
    c = mk_cmd(IDN_NOP_PROGRAM, tag, 9, 'h3, 1'b0, 0, 0);
    c.feat_addr = 8'(32'h04 | ctx);
    env.cmd(c);
    idle(5);
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    wait_rel(tag, 1);
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_ABORTED, '0, 0);
    check_poison(n0, 1, ctx, 1'b1, 1'b1, "accumulating program aborted before its fetch");
  endtask

  // ---------------------------------------------------------------------------------------
  // An aborted program, erase or copyback program cut by a channel reset (architecture,
  // Errors and recovery: a program past its confirm finishes and reports its real status,
  // interrupted or suspended programs and erases complete RESET_ABORT; recovery engine
  // chapter, Rules: CUT)
  // ---------------------------------------------------------------------------------------

  // One stopped command's end: its release, RELEASED, then the completion with status st.
  task end_stopped(idn_tag_t tag, idn_status_e st, string what);
    rec_xfer #(idn_cpl_req_t) x;
    wait_rel(tag, 1);
    no_cpl(tag, 40, "before RELEASED");
    dev(IDN_DEV_RELEASED, tag, 0);
    wait_cpl(tag, x);
    if (x != null) begin
      check(x.d.status == st, $sformatf(
            "%s (tag %0d): status %s, expected %s", what, tag, x.d.status.name(), st.name()));
      check(x.d.result == '0, $sformatf("%s (tag %0d): result %08h", what, tag, x.d.result));
    end
    check(n_dlv(tag, 1'b0) == 0, $sformatf("%s (tag %0d): a delivery", what, tag));
    check(n_cpl(tag) == 1, $sformatf("%s (tag %0d): %0d completions", what, tag, n_cpl(tag)));
  endtask

  // A copyback whose read half ends ok (both sectors clean, DATA_DONE), the outcome sent.
  task cb_read_ok(idn_tag_t tag, int die, int dst, int slot);
    idn_cmd_t c;
    c           = mk_cmd(IDN_NOP_COPYBACK, tag, die, 'h3, 1'b0, 0, 0);
    c.dst_die   = IDN_DIE_W'(dst);
    c.dst_block = IDN_BLOCK_W'(16'h0321);
    c.dst_page  = IDN_PAGE_W'(3);
    c.dst_t     = idn_t_t'(CFG.T_MAX);
    env.cmd(c);
    sec(tag, 0, slot, IDN_SR_CLEAN, 0);
    sec(tag, 1, slot + 1, IDN_SR_CLEAN, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, tag, 1'b0, 0);
    settle();
  endtask

  // A suspend of the tag's program or erase took effect (the event of the suspend names it).
  function void ev_susp(idn_tag_t tag);
    ev(IDN_EV_SUSPENDED, IDN_NOP_SUSPEND, tag, 1'b0, 0);
  endfunction

  // Program: aborted after its DATA_DONE (last confirm issued) and cut by a channel reset
  // before any status poll: RESET_ABORT; aborted after its DATA_DONE with a status poll
  // first: its real status (OP_DONE: OK); aborted after its fetch and cut before its data
  // input (no DATA_DONE): ABORTED. Erase: aborted while suspended and cut by a channel reset:
  // RESET_ABORT; aborted while queued and cut: ABORTED. Copyback: outcome ok, program issued
  // (PROG_READY, program DATA_DONE), aborted and cut by the destination channel's reset:
  // RESET_ABORT; aborted during the re-encode (DRAINED, CUT): ABORTED. Each stopped command
  // completes after its release's RELEASED; no delivery, one completion each.
  task t_abort_cut();
    idn_tag_t tag;
    // Program past its confirm, cut by the reset.
    tag = 1;
    env.cmd(mk_cmd(IDN_NOP_PROGRAM, tag, 2, 'h3, 1'b0, 0, 0));
    dev(IDN_DEV_PROG_READY, tag, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_RESET_ABORT, "program aborted after its confirm, cut by a reset");
    // Program past its confirm, status polled: its real status.
    tag = 2;
    env.cmd(mk_cmd(IDN_NOP_PROGRAM, tag, 2, 'h1, 1'b0, 0, 0));
    dev(IDN_DEV_PROG_READY, tag, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_OP_DONE, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_OK, "program aborted after its confirm, polled");
    // Program flushed before its data input: it never reached the die.
    tag = 3;
    env.cmd(mk_cmd(IDN_NOP_PROGRAM, tag, 3, 'h3, 1'b0, 0, 0));
    dev(IDN_DEV_PROG_READY, tag, 0);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_ABORTED, "program aborted before its data input, cut by a reset");
    // Erase suspended on the die, aborted, cut by the reset.
    tag = 4;
    env.cmd(mk_cmd(IDN_NOP_ERASE, tag, 1, '0, 1'b0, 0, 0));
    ev_susp(tag);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_RESET_ABORT, "erase aborted while suspended, cut by a reset");
    // Erase aborted while queued.
    tag = 5;
    env.cmd(mk_cmd(IDN_NOP_ERASE, tag, 1, '0, 1'b0, 0, 0));
    idle(5);
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_ABORTED, "erase aborted while queued");
    // Copyback program issued, aborted, cut by the destination channel's reset.
    tag = 6;
    cb_read_ok(tag, 0, 2, 20);
    dev(IDN_DEV_PROG_READY, tag, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_RESET_ABORT, "copyback program aborted after its confirm, reset");
    // Copyback aborted during the re-encode.
    tag = 7;
    cb_read_ok(tag, 1, 3, 24);
    env.abort(tag);
    settle();
    dev(IDN_DEV_DRAINED, tag, 0);
    ev(IDN_EV_CUT, IDN_NOP_PROGRAM, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_ABORTED, "copyback aborted during the re-encode");
    check(env.free_log.size() == 0, "a slot freed by the engine (programs and copybacks)");
  endtask

  // Erase (sequencer chapter, Events: an erase's DATA_DONE is its confirm D0h issued):
  // aborted after its DATA_DONE and cut by a channel reset before any status poll:
  // RESET_ABORT (the block in doubt); aborted after its DATA_DONE with a status poll first:
  // its real status (OP_DONE: OK); aborted and cut with no DATA_DONE (flushed before its
  // start job): ABORTED; not aborted, DATA_DONE then OP_DONE: OK with no release. Each
  // stopped erase completes after its release's RELEASED; one completion each.
  task t_abort_erase();
    idn_tag_t tag;
    rec_xfer #(idn_cpl_req_t) x;
    // Erase past its confirm, cut by the reset.
    tag = 9;
    env.cmd(mk_cmd(IDN_NOP_ERASE, tag, 1, '0, 1'b0, 0, 0));
    idle(5);
    ev(IDN_EV_DATA_DONE, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_RESET_ABORT, "erase aborted after its confirm, cut by a reset");
    // Erase past its confirm, status polled first: its real status.
    tag = 10;
    env.cmd(mk_cmd(IDN_NOP_ERASE, tag, 2, '0, 1'b0, 0, 0));
    idle(5);
    ev(IDN_EV_DATA_DONE, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    env.abort(tag);
    settle();
    ev(IDN_EV_OP_DONE, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_OK, "erase aborted after its confirm, polled");
    // Erase flushed before its start job: it never reached the die.
    tag = 11;
    env.cmd(mk_cmd(IDN_NOP_ERASE, tag, 3, '0, 1'b0, 0, 0));
    idle(5);
    env.abort(tag);
    settle();
    ev(IDN_EV_CUT, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    end_stopped(tag, IDN_ST_ABORTED, "erase aborted before its confirm, cut by a reset");
    // Erase not aborted: DATA_DONE, then OP_DONE.
    tag = 12;
    env.cmd(mk_cmd(IDN_NOP_ERASE, tag, 0, '0, 1'b0, 0, 0));
    idle(5);
    ev(IDN_EV_DATA_DONE, IDN_NOP_ERASE, tag, 1'b0, 0);
    settle();
    no_cpl(tag, 40, "after its DATA_DONE");
    ev(IDN_EV_OP_DONE, IDN_NOP_ERASE, tag, 1'b0, 0);
    wait_cpl(tag, x);
    check_cpl(x, IDN_ST_OK, '0, 0);
    check(n_cpl(tag) == 1, $sformatf("erase (tag %0d): %0d completions", tag, n_cpl(tag)));
    check(env.free_log.size() == 0, "a slot freed by the engine (erases)");
  endtask

  task run();
    idn_ctl_t c;
    env.idle_inputs();
    c = '0;
    c.opt[IDN_OPT_RETRY_FADDR].en = 1'b1;
    c.opt[IDN_OPT_RETRY_FADDR].code = 8'h89;
    vif.ctl = c;
    vif.rst_n = 1'b0;
    env.start();
    idle(5);
    vif.rst_n = 1'b1;
    idle(5);
    case (test)
      "rec_drained": t_drained();
      "rec_faddr_clear": t_faddr_clear();
      "rec_stale": t_stale();
      "rec_axi_retry": t_axi_retry();
      "rec_abort_prog": t_abort_prog();
      "rec_abort_read": t_abort_read();
      "rec_tmo_data": t_tmo_data();
      "rec_tmo_abort": t_tmo_abort();
      "rec_tmo_nodata": t_tmo_nodata();
      "rec_tag_reuse": t_tag_reuse();
      "rec_xor": t_xor();
      "rec_abort_cut": t_abort_cut();
      "rec_abort_erase": t_abort_erase();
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
