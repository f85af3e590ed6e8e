// dma_dlv_src: the recovery engine's delivery output.
// Function: presents queued idn_deliver_t records with random gaps, holding each until the
//   DMA takes it. A negative entry -1 - tag is the release of that tag (stop_end).
class dma_dlv_src;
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
      end else if (on && vif.deliver_ready) begin
        if (q[0] < 0) sb.rel_accept(idn_tag_t'(-1 - q[0]), vif.cycle);
        else sb.dlv_accept(q[0], vif.cycle);
        void'(q.pop_front());
        on = 1'b0;
      end
      @(negedge vif.clk);
      if (vif.rst_n && !on && (q.size() != 0) && ($urandom_range(99) >= gap_pct)) begin
        on = 1'b1;
        if (q[0] >= 0) sb.dlvs[q[0]].presented = 1'b1;
      end
      vif.deliver_valid = on;
      if (on && (q[0] < 0)) begin
        idn_deliver_t r;
        r           = '0;
        r.tag       = idn_tag_t'(-1 - q[0]);
        r.stop_end  = 1'b1;
        vif.deliver = r;
      end else begin
        vif.deliver = on ? sb.dlvs[q[0]].d : 'x;
      end
    end
  endtask
endclass
