// dma_prog_src: the die scheduler's program fetch output.
// Function: presents queued idn_prog_fetch_t records with random gaps, holding each until
//   the DMA takes it.
class dma_prog_src;
  virtual idn_dma_if vif;
  dma_sb             sb;
  int unsigned       gap_pct;
  int                q       [$];
  bit                on;

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void flush();
    q.delete();
    on = 1'b0;
  endfunction

  function bit idle();
    return (q.size() == 0) && !on;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        flush();
      end else if (on && vif.prog_fetch_ready) begin
        sb.prog_accept(q[0], vif.cycle);
        void'(q.pop_front());
        on = 1'b0;
      end
      @(negedge vif.clk);
      if (vif.rst_n && !on && (q.size() != 0) && ($urandom_range(99) >= gap_pct)) begin
        on = 1'b1;
        sb.prog_present(q[0]);
      end
      vif.prog_fetch_valid = on;
      vif.prog_fetch       = on ? sb.progs[q[0]].f : 'x;
    end
  endtask
endclass
