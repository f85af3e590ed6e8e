// dma_axi_rd: the AXI master's read client port, as the DMA sees it.
// Function: accepts read requests with random ready (at most AXI_MAX_RD outstanding) and
//   answers each from the sparse host memory after a latency; beats of one request come in
//   order, beats of different requests interleave at random (interface chapter, Memory
//   clients of the AXI master). A beat whose address is in an error unit carries err.
class dma_axi_rd;
  typedef struct {
    mem_req_t        q;
    int              idx;
    int              next;
    longint unsigned due;
  } rreq_t;

  virtual idn_dma_if      vif;
  dma_sb                  sb;
  dma_hs_chk #(mem_req_t) chk;
  int unsigned            req_bp;  // percent of cycles with ready low
  int unsigned            dat_bp;  // percent of cycles with no beat offered
  int unsigned            lat_min;
  int unsigned            lat_max;
  rreq_t                  reqs                                              [$];
  bit                     beat_on;
  int                     beat_req;
  mem_rdat_t              beat;
  int                     n_beats;
  int unsigned            max_out;  // most requests outstanding at once

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk      = new(sb, "rd_req");
    lat_min  = 4;
    lat_max  = 60;
  endfunction

  function void flush();
    reqs.delete();
    beat_on = 1'b0;
    chk.reset();
    sb.rd_pres_on = 1'b0;
  endfunction

  task run();
    forever begin
      bit rv, rr, dr, rst;
      mem_req_t rq;
      @(posedge vif.clk);
      rst = vif.rst_n;
      rv  = vif.rd_req_valid;
      rr  = vif.rd_req_ready;
      rq  = vif.rd_req;
      dr  = vif.rd_dat_ready;
      #1;
      if (!rst) begin
        flush();
      end else begin
        chk.step(rv, rr, rq, vif.cycle);
        if (rv && rr) begin
          rreq_t r;
          r.q    = rq;
          r.idx  = sb.rd_req(rq, chk.pres_cycle);
          r.next = 0;
          r.due  = vif.cycle + $urandom_range(lat_max, lat_min);
          reqs.push_back(r);
          if (reqs.size() > max_out) max_out = reqs.size();
        end
        sb.rd_pres_on   = chk.wait_q;
        sb.rd_pres_addr = rq.addr;
        if (beat_on && dr) begin
          if (reqs[beat_req].idx >= 0) begin
            sb.rd_beat(reqs[beat_req].idx, beat.err, vif.cycle,
                       reqs[beat_req].q.addr + reqs[beat_req].next * WB);
          end
          reqs[beat_req].next++;
          if (reqs[beat_req].next == reqs[beat_req].q.beats) reqs.delete(beat_req);
          beat_on = 1'b0;
        end
      end
      @(negedge vif.clk);
      vif.rd_req_ready = vif.rst_n && (reqs.size() < MAX_RD_OUT) && ($urandom_range(99) >= req_bp);
      if (vif.rst_n && !beat_on && ($urandom_range(99) >= dat_bp)) begin
        int cand[$];
        foreach (reqs[i]) if (reqs[i].due <= vif.cycle) cand.push_back(i);
        if (cand.size() != 0) begin
          longint unsigned a;
          beat_req  = cand[$urandom_range(cand.size()-1)];
          a         = reqs[beat_req].q.addr + reqs[beat_req].next * WB;
          beat.data = sb.hm.rd_word(a);
          beat.ctx  = reqs[beat_req].q.ctx;
          beat.beat = reqs[beat_req].next;
          beat.last = (reqs[beat_req].next == reqs[beat_req].q.beats - 1);
          beat.err  = sb.hm.is_err(a);
          if (beat.err) beat.data = {(CFG.AXI_DW / 32) {$urandom()}};
          if ((sb.fault == 1) && (++n_beats == 10)) beat.data[0] = !beat.data[0];
          beat_on = 1'b1;
        end
      end
      vif.rd_dat_valid = beat_on;
      vif.rd_dat       = beat_on ? beat : mem_rdat_t'('x);
    end
  endtask
endclass
