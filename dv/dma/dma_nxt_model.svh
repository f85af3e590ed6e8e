// dma_nxt_model: the buffer manager's next-slot lookup port for the DMA.
// Function: random ready; the successor from the scoreboard's next-slot table (the chains
//   the test reserved) returns NXT_LAT cycles after the grant, in order (interface chapter,
//   Buffer reservation and slot chains; buffer manager chapter, Next-slot lookups).
class dma_nxt_model;
  typedef struct {
    idn_slot_t       nxt;
    longint unsigned due;
  } rsp_t;

  virtual idn_dma_if                vif;
  dma_sb                            sb;
  dma_hs_chk #(idn_pkg::idn_slot_t) chk;
  int unsigned                      bp;
  rsp_t                             rsps [$];
  int                               n_lk;

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk      = new(sb, "nxt_slot");
  endfunction

  function void flush();
    rsps.delete();
    chk.reset();
  endfunction

  task run();
    forever begin
      bit rst, v, rdy;
      idn_slot_t s;
      @(posedge vif.clk);
      rst = vif.rst_n;
      v   = vif.nxt_valid;
      rdy = vif.nxt_ready;
      s   = vif.nxt_slot;
      #1;
      if (!rst) begin
        flush();
      end else begin
        chk.step(v, rdy, s, vif.cycle);
        if (v && rdy) begin
          rsp_t r;
          r.nxt = sb.nxt_lookup(s);
          if ((sb.fault == 6) && (++n_lk == 2)) r.nxt = r.nxt ^ 1;
          r.due = vif.cycle + NXT_LAT;
          rsps.push_back(r);
        end
      end
      @(negedge vif.clk);
      vif.nxt_ready = vif.rst_n && ($urandom_range(99) >= bp);
      if ((rsps.size() != 0) && (rsps[0].due == vif.cycle)) begin
        vif.nxt_rsp_valid = 1'b1;
        vif.nxt_rsp       = rsps[0].nxt;
        void'(rsps.pop_front());
      end else begin
        vif.nxt_rsp_valid = 1'b0;
        vif.nxt_rsp       = 'x;
      end
    end
  endtask
endclass
