// tb_fe_host: host memory model on the front end's AXI master client ports.
// Function: serves descriptor fetches (random latency and ready, requests interleaved,
//   beats of one request in order) from a sparse byte memory, with an injected SLVERR on
//   the next fetch of a chosen ring; stores completion writes (strobes) and answers them
//   after a random latency, with an injected error on a chosen completion entry (not
//   stored). Checks every fetch (64-byte aligned, whole descriptors, at most PREFETCH, one
//   ring, no wrap, no 4 KiB crossing) and every completion write (one 16-byte entry of a
//   completion ring, never an entry firmware has not read yet). Counts fetches per ring.
// Latency, handshakes: drives after each rising edge, samples handshakes at the edge.
class tb_fe_host;
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     ctx;
    int unsigned     beat;
    longint unsigned t_rdy;
    int              err_beat;  // beat answered with an error, -1 none
  } rd_t;
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     ctx;
  } aw_t;
  typedef struct {
    int unsigned     ctx;
    bit              err;
    longint unsigned t_rdy;
  } b_t;

  virtual tb_fe_if vif;
  logic [7:0] mem[longint unsigned];
  // Ring geometry, set by the firmware model
  longint unsigned sq_base[NSQ];
  int unsigned sq_n[NSQ];
  longint unsigned cq_base[NSQ];
  int unsigned cq_n[NSQ];
  bit cq_free[NSQ][];  // entry read by firmware (may be written)
  // Knobs
  int unsigned lat_min = 2;
  int unsigned lat_max = 40;
  int unsigned ready_pct = 80;
  int fetch_err_ring = -1;
  int cq_err_ring = -1;
  int cq_err_idx = -1;
  // State and statistics
  rd_t rd_q[$];
  aw_t aw_q[$];
  b_t b_q[$];
  int r_cur = -1;
  bit b_act;
  int unsigned w_beat;
  longint unsigned now;
  int unsigned n_fetch[NSQ];
  int unsigned n_fdesc[NSQ];
  int unsigned max_burst;
  int unsigned first_burst[NSQ];
  int unsigned n_fetch_err;
  int unsigned n_cq_err;
  int unsigned n_cq_wr;
  idn_err_ev_t exp_err[$];  // error events expected (host and firmware)

  function new(virtual tb_fe_if vif);
    this.vif = vif;
    foreach (first_burst[r]) first_burst[r] = 0;
  endfunction

  function logic [CFG.AXI_DW-1:0] read_beat(longint unsigned a);
    logic [CFG.AXI_DW-1:0] d;
    for (int unsigned i = 0; i < BPB; i++) d[8*i+:8] = mem.exists(a + i) ? mem[a+i] : 8'h00;
    return d;
  endfunction

  function void accept_rd(mem_req_t q);
    rd_t             r;
    longint unsigned a;
    int              ring;
    int unsigned     nd;
    a    = q.addr;
    ring = -1;
    for (int i = 0; i < NSQ; i++) begin
      if (sq_n[i] != 0 && a >= sq_base[i] && a < sq_base[i] + 64 * sq_n[i]) ring = i;
    end
    if (ring < 0) tb_fail($sformatf("fetch at %h outside every submission ring", a));
    if (a % 64 != 0) tb_fail("fetch not 64-byte aligned");
    if (q.beats == 0 || q.beats % (512 / CFG.AXI_DW) != 0) tb_fail("fetch not whole descriptors");
    nd = q.beats / (512 / CFG.AXI_DW);
    if (nd > CFG.PREFETCH) tb_fail($sformatf("fetch of %0d descriptors", nd));
    if (a + 64 * nd > sq_base[ring] + 64 * sq_n[ring]) tb_fail("fetch wraps the ring");
    if ((a % 4096) + 64 * nd > 4096) tb_fail("fetch crosses 4 KiB");
    if (q.ctx[1:0] != ring[1:0]) tb_fail("fetch context names another ring");
    n_fetch[ring]++;
    n_fdesc[ring] += nd;
    if (nd > max_burst) max_burst = nd;
    if (first_burst[ring] == 0) first_burst[ring] = nd;
    r.addr     = a;
    r.beats    = q.beats;
    r.ctx      = q.ctx;
    r.beat     = 0;
    r.t_rdy    = now + lat_min + $urandom_range(lat_max - lat_min);
    r.err_beat = -1;
    if (fetch_err_ring == ring) begin
      idn_err_ev_t ev;
      r.err_beat     = $urandom_range(q.beats - 1);
      fetch_err_ring = -1;
      n_fetch_err++;
      ev      = '0;
      ev.code = IDN_ERR_SQ_FETCH;
      ev.ring = 2'(ring);
      ev.ridx = 16'((a - sq_base[ring]) / 64);
      exp_err.push_back(ev);
    end
    rd_q.push_back(r);
  endfunction

  // One completion beat: the strobed bytes must form one 16-byte entry of a CQ.
  function void write_beat(aw_t aw, mem_wdat_t w, int unsigned beat, ref bit err);
    longint unsigned a;
    longint unsigned ent;
    int              ring;
    int unsigned     idx;
    a   = aw.addr + longint'(beat) * BPB;
    ent = 0;
    for (int unsigned i = 0; i < BPB; i++) begin
      if (w.strb[i]) begin
        ent = (a + i) & ~64'hF;
        break;
      end
    end
    if (BPB >= 16) begin
      for (int unsigned i = 0; i < BPB; i++) begin
        if (w.strb[i] != ((a + i) >= ent && (a + i) < ent + 16)) tb_fail("completion strobes");
      end
    end else if (w.strb != '1) begin
      tb_fail("completion strobes not full on a narrow bus");
    end
    ring = -1;
    for (int i = 0; i < NSQ; i++) begin
      if (cq_n[i] != 0 && ent >= cq_base[i] && ent < cq_base[i] + 16 * cq_n[i]) ring = i;
    end
    if (ring < 0) tb_fail($sformatf("completion write at %h outside every ring", ent));
    idx = (ent - cq_base[ring]) / 16;
    if (beat == 0 || BPB >= 16) begin
      if (!cq_free[ring][idx]) begin
        tb_fail($sformatf("CQ %0d entry %0d overwritten before firmware read it", ring, idx));
      end
      if (ring == cq_err_ring && idx == cq_err_idx) begin
        idn_err_ev_t ev;
        err = 1;
        cq_err_ring = -1;
        n_cq_err++;
        ev      = '0;
        ev.code = IDN_ERR_CQ_WRITE;
        ev.ring = 2'(ring);
        ev.ridx = 16'(idx);
        exp_err.push_back(ev);
      end
    end
    if (!err) begin
      for (int unsigned i = 0; i < BPB; i++) if (w.strb[i]) mem[a+i] = w.data[8*i+:8];
      if (w.last) begin
        cq_free[ring][idx] = 0;
        n_cq_wr++;
      end
    end
  endfunction

  function bit rnd(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  task run();
    bit cur_err;
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        rd_q.delete();
        aw_q.delete();
        b_q.delete();
        r_cur  = -1;
        b_act  = 0;
        w_beat = 0;
        vif.rd_req_ready <= 1'b0;
        vif.rd_dat_valid <= 1'b0;
        vif.wr_req_ready <= 1'b0;
        vif.wr_dat_ready <= 1'b0;
        vif.wr_rsp_valid <= 1'b0;
        continue;
      end
      if (vif.rd_req_valid && vif.rd_req_ready) accept_rd(vif.rd_req);
      if (vif.rd_dat_valid && vif.rd_dat_ready) begin
        if (rd_q[r_cur].beat == rd_q[r_cur].beats - 1) rd_q.delete(r_cur);
        else rd_q[r_cur].beat++;
        r_cur = -1;
      end
      if (vif.wr_req_valid && vif.wr_req_ready) begin
        aw_t aw;
        aw.addr  = vif.wr_req.addr;
        aw.beats = vif.wr_req.beats;
        aw.ctx   = vif.wr_req.ctx;
        if (aw.beats != ((BPB >= 16) ? 1 : 16 / BPB)) tb_fail("completion write length");
        aw_q.push_back(aw);
      end
      if (vif.wr_dat_valid && vif.wr_dat_ready) begin
        if (aw_q.size() == 0) tb_fail("completion data before its request");
        write_beat(aw_q[0], vif.wr_dat, w_beat, cur_err);
        if (vif.wr_dat.last != (w_beat == aw_q[0].beats - 1)) tb_fail("completion last beat");
        if (vif.wr_dat.last) begin
          b_t b;
          b.ctx   = aw_q[0].ctx;
          b.err   = cur_err;
          b.t_rdy = now + lat_min + $urandom_range(lat_max - lat_min);
          b_q.push_back(b);
          void'(aw_q.pop_front());
          w_beat  = 0;
          cur_err = 0;
        end else begin
          w_beat++;
        end
      end
      if (vif.wr_rsp_valid && vif.wr_rsp_ready) b_act = 0;
      // Next values
      if (r_cur < 0) begin
        int cand[$];
        vif.rd_dat_valid <= 1'b0;
        foreach (rd_q[i]) if (rd_q[i].t_rdy <= now) cand.push_back(i);
        if (cand.size() > 0 && rnd(ready_pct)) begin
          mem_rdat_t d;
          r_cur  = cand[$urandom_range(cand.size()-1)];
          d      = '0;
          d.data = read_beat(rd_q[r_cur].addr + longint'(rd_q[r_cur].beat) * BPB);
          d.ctx  = rd_q[r_cur].ctx;
          d.beat = rd_q[r_cur].beat;
          d.last = (rd_q[r_cur].beat == rd_q[r_cur].beats - 1);
          d.err  = (int'(rd_q[r_cur].beat) == rd_q[r_cur].err_beat);
          vif.rd_dat       <= d;
          vif.rd_dat_valid <= 1'b1;
        end
      end
      if (!b_act) begin
        int cand[$];
        vif.wr_rsp_valid <= 1'b0;
        foreach (b_q[i]) if (b_q[i].t_rdy <= now) cand.push_back(i);
        if (cand.size() > 0 && rnd(ready_pct)) begin
          int        j;
          mem_wrsp_t r;
          j     = cand[$urandom_range(cand.size()-1)];
          r     = '0;
          r.ctx = b_q[j].ctx;
          r.err = b_q[j].err;
          vif.wr_rsp       <= r;
          vif.wr_rsp_valid <= 1'b1;
          b_act = 1;
          b_q.delete(j);
        end
      end
      vif.rd_req_ready <= rnd(ready_pct);
      vif.wr_req_ready <= rnd(ready_pct);
      vif.wr_dat_ready <= rnd(ready_pct);
    end
  endtask
endclass
