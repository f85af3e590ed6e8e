// dma_ev_sink: the recovery engine's DMA event input and the scheduler's prog_ready input.
// Function: random ready on dma_ev; every event, every prog_ready pulse (no back-pressure),
//   every abort and every command acceptance snoop goes to the scoreboard.
class dma_ev_sink;
  virtual idn_dma_if                  vif;
  dma_sb                              sb;
  dma_hs_chk #(idn_pkg::idn_dma_ev_t) chk;
  int unsigned                        bp;

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk      = new(sb, "dma_ev");
  endfunction

  task run();
    forever begin
      bit rst, ev, er, pv, pe, av;
      idn_dma_ev_t e;
      idn_tag_t pt, at, ct;
      bit cv;
      @(posedge vif.clk);
      rst = vif.rst_n;
      ev  = vif.dma_ev_valid;
      er  = vif.dma_ev_ready;
      e   = vif.dma_ev;
      pv  = vif.prog_ready_valid;
      pt  = vif.prog_ready_tag;
      pe  = vif.prog_ready_err;
      av  = vif.abort_valid;
      at  = vif.abort_tag;
      cv  = vif.cmd_valid;
      ct  = vif.cmd_tag;
      // Phase 2: after every free, response and encode done of the same edge.
      #2;
      if (!rst) begin
        chk.reset();
      end else begin
        chk.step(ev, er, e, vif.cycle);
        if (pv) sb.prog_ready(pt, pe, vif.cycle);
        if (ev && er) sb.dma_ev(e, vif.cycle);
        if (av) sb.abort(at, vif.cycle);
        if (cv) sb.accept(ct, vif.cycle);
      end
      @(negedge vif.clk);
      vif.dma_ev_ready = vif.rst_n && ($urandom_range(99) >= bp);
    end
  endtask
endclass
