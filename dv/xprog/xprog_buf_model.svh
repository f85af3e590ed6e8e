// xprog_buf_model: the buffer manager's ports of the DMA's program path.
// Function: the write port with random ready (slot words reach the scoreboard through its
//   own sample), the next-slot lookup port (random ready; the successor from the chains the
//   test reserved, NXT_LAT cycles after the grant, in order) and the free port (random
//   ready; frees reach the scoreboard through its sample).
class xprog_buf_model;
  typedef struct {
    idn_slot_t       nxt;
    longint unsigned due;
  } rsp_t;

  virtual idn_xprog_if vif;
  xprog_sb             sb;
  int unsigned         wr_bp;
  int unsigned         nxt_bp;
  int unsigned         free_bp;
  int                  next_of[int];  // chain links reserved by the test
  rsp_t                rsps                                              [$];

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void link(int slots[$]);
    for (int k = 0; k + 1 < slots.size(); k++) next_of[slots[k]] = slots[k+1];
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        rsps.delete();
        vif.bufw_req_ready = 1'b0;
        vif.nxt_ready      = 1'b0;
        vif.free_ready     = 1'b0;
        vif.nxt_rsp_valid  = 1'b0;
        vif.nxt_rsp        = 'x;
      end else begin
        vif.bufw_req_ready = ($urandom_range(99) >= wr_bp);
        vif.nxt_ready      = ($urandom_range(99) >= nxt_bp);
        vif.free_ready     = ($urandom_range(99) >= free_bp);
        if ((rsps.size() != 0) && (rsps[0].due <= vif.cycle)) begin
          vif.nxt_rsp_valid = 1'b1;
          vif.nxt_rsp       = rsps[0].nxt;
          void'(rsps.pop_front());
        end else begin
          vif.nxt_rsp_valid = 1'b0;
          vif.nxt_rsp       = 'x;
        end
      end
      #3;
      if (vif.rst_n && vif.nxt_valid && vif.nxt_ready) begin
        rsp_t r;
        if (!next_of.exists(vif.nxt_slot)) begin
          sb.fail($sformatf(
                  "next-slot lookup of slot %0d, the last of its chain or in none", vif.nxt_slot));
          r.nxt = '0;
        end else begin
          r.nxt = idn_slot_t'(next_of[vif.nxt_slot]);
        end
        r.due = vif.cycle + NXT_LAT;
        rsps.push_back(r);
      end
    end
  endtask
endclass
