// xprog_axi_rd: the AXI master's read client port, as the DMA's program path sees it.
// Function: accepts read requests with random ready (at most AXI_MAX_RD outstanding) and
//   answers each from the host memory function after a random latency; beats of one request
//   come in order, beats of different requests interleave at random (interface chapter,
//   Memory clients of the AXI master). A beat whose address is in an error unit carries err
//   and random data. A stall window holds ready low (directed tests).
class xprog_axi_rd;
  typedef struct {
    mem_req_t        q;
    int              next;
    longint unsigned due;
  } rreq_t;

  virtual idn_xprog_if vif;
  xprog_sb             sb;
  int unsigned         req_bp;  // percent of cycles with ready low
  int unsigned         dat_bp;  // percent of cycles with no beat offered
  int unsigned         lat_min;
  int unsigned         lat_max;
  rreq_t               reqs                                              [$];
  bit                  beat_on;
  int                  beat_req;
  mem_rdat_t           beat;

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
    lat_min  = 4;
    lat_max  = 60;
  endfunction

  function void flush();
    reqs.delete();
    beat_on = 1'b0;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        flush();
        vif.rd_req_ready = 1'b0;
        vif.rd_dat_valid = 1'b0;
        vif.rd_dat       = 'x;
      end else begin
        vif.rd_req_ready = (reqs.size() < MAX_RD_OUT) && ($urandom_range(99) >= req_bp);
        if (!beat_on && ($urandom_range(99) >= dat_bp)) begin
          int cand[$];
          foreach (reqs[i]) if (reqs[i].due <= vif.cycle) cand.push_back(i);
          if (cand.size() != 0) begin
            longint unsigned a;
            beat_req  = cand[$urandom_range(cand.size()-1)];
            a         = reqs[beat_req].q.addr + reqs[beat_req].next * WB;
            beat.data = host_word(a);
            beat.ctx  = reqs[beat_req].q.ctx;
            beat.beat = reqs[beat_req].next;
            beat.last = (reqs[beat_req].next == reqs[beat_req].q.beats - 1);
            beat.err  = sb.err_unit.exists(a / WB);
            if (beat.err) beat.data = {(CFG.AXI_DW / 32) {$urandom()}};
            beat_on = 1'b1;
          end
        end
        vif.rd_dat_valid = beat_on;
        vif.rd_dat       = beat_on ? beat : mem_rdat_t'('x);
      end
      #3;
      if (vif.rst_n) begin
        if (vif.rd_req_valid && vif.rd_req_ready) begin
          rreq_t r;
          r.q    = vif.rd_req;
          r.next = 0;
          r.due  = vif.cycle + $urandom_range(lat_max, lat_min);
          reqs.push_back(r);
        end
        if (beat_on && vif.rd_dat_ready) begin
          reqs[beat_req].next++;
          if (reqs[beat_req].next == reqs[beat_req].q.beats) reqs.delete(beat_req);
          beat_on = 1'b0;
        end
      end
    end
  endtask
endclass
