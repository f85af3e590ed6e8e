// dma_free_sink: the buffer manager's DMA free port.
// Function: random ready; every free is checked by the scoreboard (slot held, no double
//   free, not in use, prog flag, chain order); every cycle of the port is reported too (the
//   retire cycle of a delivery from its free's first presentation).
class dma_free_sink;
  virtual idn_dma_if                    vif;
  dma_sb                                sb;
  dma_hs_chk #(idn_pkg::idn_free_req_t) chk;
  int unsigned                          bp;

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk      = new(sb, "free");
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        chk.reset();
      end else begin
        chk.step(vif.free_valid, vif.free_ready, vif.free, vif.cycle);
        sb.free_obs(vif.free_valid, vif.free_ready, vif.free, vif.cycle);
        if (vif.free_valid && vif.free_ready) sb.free(vif.free, vif.cycle);
      end
      @(negedge vif.clk);
      vif.free_ready = vif.rst_n && ($urandom_range(99) >= bp);
    end
  endtask
endclass
