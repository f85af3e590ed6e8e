// xprog_sched_model: the die scheduler's and recovery engine's ports of the DMA's program
//   path: program fetches, prog_ready, events and releases.
// Function: presents the queued fetches in order with random gaps (the presented program is
//   named to the scoreboard), takes events with random ready, and sends the release of a
//   stopped tag (idn_deliver_t with stop_end, DMA chapter, Stop state and release) before
//   its reuse, waiting for its RELEASED.
class xprog_sched_model;
  virtual idn_xprog_if vif;
  xprog_sb             sb;
  int unsigned         gap_pct;
  int unsigned         ev_bp;
  int                  q             [$];
  bit                  on;
  idn_tag_t            rel_q         [$];
  bit                  rel_on;
  bit                  released[int];

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function bit idle();
    return (q.size() == 0) && !on;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        q.delete();
        on = 1'b0;
        rel_q.delete();
        rel_on               = 1'b0;
        vif.deliver_valid    = 1'b0;
        vif.prog_fetch_valid = 1'b0;
        vif.prog_fetch       = 'x;
        vif.dma_ev_ready     = 1'b0;
      end else begin
        if (!on && (q.size() != 0) && ($urandom_range(99) >= gap_pct)) begin
          on           = 1'b1;
          sb.pres_prog = q[0];
        end
        vif.prog_fetch_valid = on;
        vif.prog_fetch       = on ? sb.progs[q[0]].f : 'x;
        vif.dma_ev_ready     = ($urandom_range(99) >= ev_bp);
        if (!rel_on && rel_q.size() != 0) begin
          rel_on               = 1'b1;
          vif.deliver          = '0;
          vif.deliver.tag      = rel_q[0];
          vif.deliver.stop_end = 1'b1;
        end
        vif.deliver_valid = rel_on;
      end
      #3;
      if (vif.rst_n && on && vif.prog_fetch_ready) begin
        void'(q.pop_front());
        on = 1'b0;
      end
      if (vif.rst_n && rel_on && vif.deliver_ready) begin
        void'(rel_q.pop_front());
        rel_on = 1'b0;
      end
      if (vif.rst_n && vif.dma_ev_valid && vif.dma_ev_ready &&
          (vif.dma_ev.ev == IDN_DEV_RELEASED)) begin
        released[vif.dma_ev.tag] = 1'b1;
      end
    end
  endtask

  task send_release(idn_tag_t tag);
    released.delete(tag);
    rel_q.push_back(tag);
    while (!released.exists(tag) && vif.rst_n) @(negedge vif.clk);
  endtask
endclass
