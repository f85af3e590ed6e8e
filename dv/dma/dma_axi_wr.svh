// dma_axi_wr: the AXI master's write client port, as the DMA sees it.
// Function: accepts write requests with random ready (at most AXI_MAX_WR outstanding), then
//   their data beats in request order with random ready, checks the last flag, and answers
//   each request once after its last beat and a latency, in any order; err when a beat
//   falls in an error unit (interface chapter, Memory clients of the AXI master).
class dma_axi_wr;
  typedef struct {
    mem_req_t        q;
    int              idx;
    int unsigned     off0;
    int              rcv;
    bit              err;
    longint unsigned due;
  } wreq_t;

  virtual idn_dma_if       vif;
  dma_sb                   sb;
  dma_hs_chk #(mem_req_t)  chk_req;
  dma_hs_chk #(mem_wdat_t) chk_dat;
  int unsigned             req_bp;
  int unsigned             dat_bp;
  int unsigned             rsp_bp;
  int unsigned             lat_min;
  int unsigned             lat_max;
  wreq_t                   reqs                                          [$];
  bit                      rsp_on;
  int                      rsp_req;
  int unsigned             max_out;  // most requests outstanding at once

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk_req  = new(sb, "wr_req");
    chk_dat  = new(sb, "wr_dat");
    lat_min  = 4;
    lat_max  = 60;
  endfunction

  function void flush();
    reqs.delete();
    rsp_on = 1'b0;
    chk_req.reset();
    chk_dat.reset();
    sb.wr_pres_on = 1'b0;
  endfunction

  function int data_head();
    foreach (reqs[i]) if (reqs[i].rcv < reqs[i].q.beats) return i;
    return -1;
  endfunction

  task run();
    forever begin
      bit rst, qv, qr, dv, dr, sr;
      mem_req_t  q;
      mem_wdat_t w;
      @(posedge vif.clk);
      rst = vif.rst_n;
      qv  = vif.wr_req_valid;
      qr  = vif.wr_req_ready;
      q   = vif.wr_req;
      dv  = vif.wr_dat_valid;
      dr  = vif.wr_dat_ready;
      w   = vif.wr_dat;
      sr  = vif.wr_rsp_ready;
      #1;
      if (!rst) begin
        flush();
      end else begin
        chk_req.step(qv, qr, q, vif.cycle);
        chk_dat.step(dv, dr, w, vif.cycle);
        if (dv && dr) begin
          int h;
          h = data_head();
          if (w.last !== (reqs[h].rcv == reqs[h].q.beats - 1)) begin
            sb.fail($sformatf(
                    "write beat %0d of %0d of request %h: last = %0d %s",
                    reqs[h].rcv,
                    reqs[h].q.beats,
                    reqs[h].q.addr,
                    w.last,
                    "(interface chapter, Memory clients of the AXI master)"
                    ));
          end
          if (reqs[h].idx >= 0) sb.wr_beat(reqs[h].idx, reqs[h].off0 + reqs[h].rcv * WB, w);
          reqs[h].rcv++;
          if (reqs[h].rcv == reqs[h].q.beats) begin
            reqs[h].due = vif.cycle + $urandom_range(lat_max, lat_min);
          end
        end
        if (qv && qr) begin
          wreq_t r;
          r.q   = q;
          r.idx = sb.wr_req(q, chk_req.pres_cycle, r.off0);
          r.rcv = 0;
          r.err = 1'b0;
          for (int i = 0; i < r.q.beats; i++) if (sb.hm.is_err(r.q.addr + i * WB)) r.err = 1'b1;
          reqs.push_back(r);
          if (reqs.size() > max_out) max_out = reqs.size();
        end
        sb.wr_pres_on   = chk_req.wait_q;
        sb.wr_pres_addr = q.addr;
        if (rsp_on && sr) begin
          if (reqs[rsp_req].idx >= 0) sb.wr_rsp(reqs[rsp_req].idx, reqs[rsp_req].err, vif.cycle);
          reqs.delete(rsp_req);
          rsp_on = 1'b0;
        end
      end
      @(negedge vif.clk);
      vif.wr_req_ready = vif.rst_n && (reqs.size() < MAX_WR_OUT) && ($urandom_range(99) >= req_bp);
      vif.wr_dat_ready = vif.rst_n && (data_head() >= 0) && ($urandom_range(99) >= dat_bp);
      if (vif.rst_n && !rsp_on && ($urandom_range(99) >= rsp_bp)) begin
        int cand[$];
        foreach (reqs[i]) begin
          if ((reqs[i].rcv == reqs[i].q.beats) && (reqs[i].due <= vif.cycle)) cand.push_back(i);
        end
        if (cand.size() != 0) begin
          rsp_req = cand[$urandom_range(cand.size()-1)];
          rsp_on  = 1'b1;
        end
      end
      vif.wr_rsp_valid = rsp_on;
      if (rsp_on) begin
        vif.wr_rsp.ctx = reqs[rsp_req].q.ctx;
        vif.wr_rsp.err = reqs[rsp_req].err;
      end else begin
        vif.wr_rsp = mem_wrsp_t'('x);
      end
    end
  endtask
endclass
