// dma_sgl_resp: the front end's scatter-list lookup port (tag table).
// Function: random ready on the request (the valid/ready rule allows it); the idn_sgl_t of
//   the tag returns SGL_LAT cycles after the request, in order, with no back-pressure
//   (front end chapter, tag table).
class dma_sgl_resp;
  typedef struct {
    idn_sgl_t        sgl;
    longint unsigned due;
  } rsp_t;

  virtual idn_dma_if               vif;
  dma_sb                           sb;
  dma_hs_chk #(idn_pkg::idn_tag_t) chk;
  int unsigned                     bp;
  rsp_t                            rsps  [$];
  int                              n_req;

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk      = new(sb, "sgl_tag");
  endfunction

  function void flush();
    rsps.delete();
    chk.reset();
  endfunction

  task run();
    forever begin
      bit rst, v, rdy;
      idn_tag_t t;
      @(posedge vif.clk);
      rst = vif.rst_n;
      v   = vif.sgl_valid;
      rdy = vif.sgl_ready;
      t   = vif.sgl_tag;
      #1;
      if (!rst) begin
        flush();
      end else begin
        chk.step(v, rdy, t, vif.cycle);
        if (v && rdy) begin
          rsp_t r;
          r.sgl = sb.sgl_req(t);
          if ((sb.fault == 2) && (n_req == 2)) foreach (r.sgl.seg[j]) r.sgl.seg[j].addr += 1;
          r.due = vif.cycle + SGL_LAT;
          rsps.push_back(r);
          n_req++;
        end
      end
      @(negedge vif.clk);
      vif.sgl_ready = vif.rst_n && ($urandom_range(99) >= bp);
      if ((rsps.size() != 0) && (rsps[0].due == vif.cycle)) begin
        vif.sgl_rsp_valid = 1'b1;
        vif.sgl           = rsps[0].sgl;
        void'(rsps.pop_front());
      end else begin
        vif.sgl_rsp_valid = 1'b0;
        vif.sgl           = 'x;
      end
    end
  endtask
endclass
