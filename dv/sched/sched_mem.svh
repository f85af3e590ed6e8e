// sched_mem: models of the buffer manager's reservation port and of the DMA's program
// fetch. Reservations are accepted with random back-pressure and answered after a random
// delay with a fresh head slot; a fetch is accepted with random back-pressure and its data
// reported ready (prog_ready pulse) after a random delay, or, for a share of the fetches,
// reported failed (prog_ready with err: the scheduler must drop the program with a CUT).
class sched_mem;
  virtual idn_sched_if #(.NCH(CFG.NUM_CH), .ND(NUM_DIES)) vif;
  sched_sb                                                sb;
  sched_cfg                                               cfg;
  int                                                     now;
  bit                                                     rsp_pend;
  int                                                     rsp_due;
  int                                                     next_head;
  int                                                     ready_tag [$];
  int                                                     ready_due [$];
  bit                                                     ready_err [$];
  int                                                     n_ferr;

  function new(
  virtual idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) v,
  sched_sb s,
  sched_cfg c);
    vif = v;
    sb = s;
    cfg = c;
    n_ferr = 0;
    reset();
  endfunction

  function void reset();
    now = 0;
    rsp_pend = 0;
    next_head = 0;
    ready_tag.delete();
    ready_due.delete();
    ready_err.delete();
  endfunction

  function void step();
    now++;
    // Reservation port.
    if (vif.res_req_valid && vif.res_req_ready) begin
      if (rsp_pend) sb.fail("second reservation before the response");
      rsp_pend = 1;
      rsp_due  = now + $urandom_range(1, 8);
      sb.reservation(next_head, vif.res_req.count, vif.res_req.prog);
    end
    if (vif.res_rsp_valid && vif.res_rsp_ready) begin
      rsp_pend  = 0;
      next_head = (next_head + 1) % (1 << idn_pkg::IDN_SLOT_W);
    end
    vif.res_rsp_valid <= rsp_pend && (now >= rsp_due) && !(vif.res_rsp_valid && vif.res_rsp_ready);
    vif.res_rsp.head_slot <= idn_pkg::idn_slot_t'(next_head);
    if (vif.res_rsp_valid && vif.res_rsp_ready) vif.res_rsp_valid <= 1'b0;
    vif.res_req_ready <= !rsp_pend && ($urandom_range(
        0, 99
    ) < 60) && !(vif.res_req_valid && vif.res_req_ready);
    // Program fetches.
    if (vif.prog_fetch_valid && vif.prog_fetch_ready) begin
      sb.fetch(vif.prog_fetch);
      ready_tag.push_back(vif.prog_fetch.tag);
      ready_due.push_back(now + $urandom_range(10, 150));
      // No draw without failures, so the other tests keep their random stream.
      ready_err.push_back((cfg.ferr_pct != 0) && ($urandom_range(0, 999) < cfg.ferr_pct));
    end
    vif.prog_fetch_ready <= ($urandom_range(0, 99) < 70);
    vif.prog_ready_valid <= 1'b0;
    vif.prog_ready_err   <= 1'b0;
    if (ready_tag.size() != 0 && ready_due[0] <= now) begin
      int t = ready_tag.pop_front();
      bit e = ready_err.pop_front();
      void'(ready_due.pop_front());
      vif.prog_ready_valid <= 1'b1;
      vif.prog_ready_err   <= e;
      vif.prog_ready_tag   <= idn_pkg::idn_tag_t'(t);
      if (e) begin
        sb.tags[t].expect_cut = 1;
        n_ferr++;
      end else begin
        sb.tags[t].prog_ready = 1;
      end
    end
  endfunction
endclass
