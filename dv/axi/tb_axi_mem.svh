// tb_axi_mem: AXI4 slave memory model with protocol checks.
// Function: accepts AR and AW with random ready, answers reads after a random latency, out
//   of order across IDs and (optionally) with the beats of different IDs interleaved,
//   collects W beats in AW order and answers B out of order. Pages chosen by err_page
//   answer SLVERR or DECERR (reads per beat, writes per burst; erroneous writes are not
//   stored). Checks: INCR, full-width size, no 4 KiB crossing, at most 256 beats, no ID
//   reused while outstanding, outstanding limits, WLAST on the last beat. Counts
//   addresses, beats and the largest number of outstanding reads and writes.
// Latency, handshakes: drives the response struct with non-blocking assignments after
//   each rising clock edge and samples handshakes at the edge.
class tb_axi_mem;
  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned t_rdy;
  } rd_t;
  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
  } aw_t;
  typedef struct {
    int unsigned     id;
    logic [1:0]      resp;
    longint unsigned t_rdy;
  } b_t;

  virtual tb_axi_if       vif;
  knobs_t                 k;
  string                  name;
  logic             [7:0] mem[longint unsigned];
  rd_t                    rd_q                                                          [$];
  aw_t                    aw_q                                                          [$];
  axi_w_t                 w_q                                                           [$];
  b_t                     b_q                                                           [$];
  bit                     rd_busy[int unsigned];
  bit                     wr_busy[int unsigned];
  int                     r_cur;  // index into rd_q of the beat presented, -1: none
  int                     r_stick;  // without interleaving: ID of the burst in progress
  bit                     b_act;
  int unsigned            w_beat;
  longint unsigned        now;
  int unsigned            rd_out;
  int unsigned            wr_out;
  int unsigned            rd_out_max;
  int unsigned            wr_out_max;
  int unsigned            n_ar;
  int unsigned            n_aw;
  int unsigned            n_r;
  int unsigned            n_w;
  longint unsigned        t_first_r;
  longint unsigned        t_last_r;
  longint unsigned        t_first_w;
  longint unsigned        t_last_w;

  function new(virtual tb_axi_if vif, knobs_t k, string name);
    this.vif  = vif;
    this.k    = k;
    this.name = name;
    clear();
  endfunction

  function void clear();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    rd_busy.delete();
    wr_busy.delete();
    r_cur   = -1;
    r_stick = -1;
    b_act   = 0;
    w_beat  = 0;
    rd_out  = 0;
    wr_out  = 0;
  endfunction

  function void fail(string why);
    $display("IDN-TEST FAIL %s %s (cycle %0d)", name, why, now);
    $fatal(1, "axi slave model check");
  endfunction

  function logic [CFG.AXI_DW-1:0] read_beat(longint unsigned a);
    logic [CFG.AXI_DW-1:0] d;
    for (int unsigned i = 0; i < BPB; i++) begin
      d[8*i+:8] = mem.exists(a + i) ? mem[a+i] : fill_byte(a + i);
    end
    return d;
  endfunction

  function void check_ax(axi_ax_t ax, string ch);
    longint unsigned a;
    a = longint'(ax.addr);
    if (ax.burst != idn_pkg::IDN_AXI_INCR) fail({ch, " burst not INCR"});
    if (ax.size != 3'($clog2(BPB))) fail({ch, " size not the bus width"});
    if (a % BPB != 0) fail({ch, " address not aligned to the bus"});
    if ((a % 4096) + (longint'(ax.len) + 1) * BPB > 4096) begin
      fail($sformatf("%s crosses 4 KiB: addr %h len %0d", ch, a, ax.len));
    end
  endfunction

  function void accept_ar(axi_ax_t ar);
    rd_t r;
    check_ax(ar, "AR");
    if (rd_busy.exists(ar.id)) fail($sformatf("AR ID %0d reused while outstanding", ar.id));
    rd_busy[ar.id] = 1;
    rd_out++;
    if (rd_out > CFG.AXI_MAX_RD) fail("more than AXI_MAX_RD reads outstanding");
    if (rd_out > rd_out_max) rd_out_max = rd_out;
    r.id    = ar.id;
    r.addr  = ar.addr;
    r.len   = ar.len;
    r.beat  = 0;
    r.t_rdy = now + k.lat_min + $urandom_range(k.lat_max - k.lat_min);
    rd_q.push_back(r);
    n_ar++;
  endfunction

  function void accept_aw(axi_ax_t aw);
    aw_t w;
    check_ax(aw, "AW");
    if (wr_busy.exists(aw.id)) fail($sformatf("AW ID %0d reused while outstanding", aw.id));
    wr_busy[aw.id] = 1;
    wr_out++;
    if (wr_out > CFG.AXI_MAX_WR) fail("more than AXI_MAX_WR writes outstanding");
    if (wr_out > wr_out_max) wr_out_max = wr_out;
    w.id   = aw.id;
    w.addr = aw.addr;
    w.len  = aw.len;
    aw_q.push_back(w);
    n_aw++;
  endfunction

  // W beats belong to the AWs in order (AXI4 has no write interleaving).
  function void match_w();
    while ((aw_q.size() > 0) && (w_q.size() > 0)) begin
      aw_t             aw;
      axi_w_t          w;
      longint unsigned a;
      aw = aw_q[0];
      w  = w_q.pop_front();
      a  = aw.addr + longint'(w_beat) * BPB;
      if (w.last != (w_beat == aw.len)) fail($sformatf("WLAST wrong at beat %0d", w_beat));
      if (!err_page(a, k.err_en)) begin
        for (int unsigned i = 0; i < BPB; i++) begin
          if (w.strb[i]) mem[a+i] = w.data[8*i+:8];
        end
      end
      if (w_beat == aw.len) begin
        b_t b;
        b.id    = aw.id;
        b.resp  = err_page(aw.addr, k.err_en) ? err_resp(aw.addr) : idn_pkg::IDN_AXI_OKAY;
        b.t_rdy = now + k.lat_min + $urandom_range(k.lat_max - k.lat_min);
        b_q.push_back(b);
        void'(aw_q.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
  endfunction

  function bit rnd_pct(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  task run();
    axi_req_t req;
    axi_rsp_t rsp;
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        clear();
        mem.delete();
        n_ar = 0;
        n_aw = 0;
        vif.axi_rsp <= '0;
        continue;
      end
      req = vif.axi_req;
      rsp = vif.axi_rsp;
      // Handshakes of the edge just passed
      if (req.ar_valid && rsp.ar_ready) accept_ar(req.ar);
      if (req.aw_valid && rsp.aw_ready) accept_aw(req.aw);
      if (req.w_valid && rsp.w_ready) begin
        w_q.push_back(req.w);
        n_w++;
        if (t_first_w == 0) t_first_w = now;
        t_last_w = now;
      end
      if (rsp.r_valid && req.r_ready) begin
        n_r++;
        if (t_first_r == 0) t_first_r = now;
        t_last_r = now;
        if (rd_q[r_cur].beat == rd_q[r_cur].len) begin
          rd_busy.delete(rd_q[r_cur].id);
          rd_q.delete(r_cur);
          rd_out--;
          r_stick = -1;
        end else begin
          rd_q[r_cur].beat++;
          r_stick = k.interleave ? -1 : int'(rd_q[r_cur].id);
        end
        r_cur = -1;
      end
      if (rsp.b_valid && req.b_ready) begin
        b_act = 0;
        wr_busy.delete(rsp.b.id);
        wr_out--;
      end
      match_w();
      // Next response values; a presented beat is held until taken.
      if (r_cur == -1) begin
        int cand[$];
        rsp.r_valid = 1'b0;
        for (int i = 0; i < rd_q.size(); i++) begin
          if ((r_stick >= 0) ? (int'(rd_q[i].id) == r_stick) : (rd_q[i].t_rdy <= now)) begin
            cand.push_back(i);
          end
        end
        if ((cand.size() > 0) && rnd_pct(k.ready_pct)) begin
          r_cur = cand[$urandom_range(cand.size()-1)];
          rsp.r.id = CFG.AXI_IDW'(rd_q[r_cur].id);
          rsp.r.data = read_beat(rd_q[r_cur].addr + longint'(rd_q[r_cur].beat) * BPB);
          rsp.r.resp = err_page(rd_q[r_cur].addr, k.err_en) ? err_resp(rd_q[r_cur].addr) :
              idn_pkg::IDN_AXI_OKAY;
          rsp.r.last = (rd_q[r_cur].beat == rd_q[r_cur].len);
          rsp.r_valid = 1'b1;
        end
      end
      if (!b_act) begin
        int cand[$];
        rsp.b_valid = 1'b0;
        for (int i = 0; i < b_q.size(); i++) begin
          if (b_q[i].t_rdy <= now) cand.push_back(i);
        end
        if ((cand.size() > 0) && rnd_pct(k.ready_pct)) begin
          int j;
          j           = cand[$urandom_range(cand.size()-1)];
          rsp.b.id    = CFG.AXI_IDW'(b_q[j].id);
          rsp.b.resp  = b_q[j].resp;
          rsp.b_valid = 1'b1;
          b_act       = 1;
          b_q.delete(j);
        end
      end
      rsp.ar_ready = rnd_pct(k.ready_pct);
      rsp.aw_ready = rnd_pct(k.ready_pct);
      rsp.w_ready  = rnd_pct(k.ready_pct);
      vif.axi_rsp <= rsp;
    end
  endtask
endclass
