// idn_axi_mem: AXI4 slave memory model of host memory (host clock). Sparse byte array;
// unwritten bytes read as 00h. Reads answer after a random latency (lat_min..lat_max host
// cycles) or a fixed one, out of order across IDs, optionally with beats of different IDs
// interleaved. Write data is taken in AW order (data may lead its address) and stored per
// strobe; B answers after a latency, out of order. Random ready and valid back-pressure on
// every channel. Error injection: address ranges that answer SLVERR or DECERR (reads per
// beat, writes per burst; an erroneous write is not stored), optionally for a limited
// number of transactions. Handshakes are read from the interface's captured flags at the
// falling edge; outputs are driven right after it.
class idn_axi_mem;
  typedef struct {
    longint     lo;
    longint     hi;     // exclusive
    logic [1:0] resp;
    bit         on_rd;
    bit         on_wr;
    int         count;  // transactions left, -1 unlimited
  } err_rng_t;
  typedef struct {
    int unsigned id;
    longint      addr;
    int unsigned len;
    int unsigned beat;
    longint      due;
    logic [1:0]  resp;
  } rd_t;
  typedef struct {
    int unsigned id;
    longint      addr;
    int unsigned len;
    int unsigned got;
    longint      aw_cyc;
    longint      due;
    logic [1:0]  resp;
    longint      wlo;     // lowest byte address written with a strobe, -1 none
    longint      whi;     // highest written plus one
  } wr_t;

  string name = "axi_mem";
  virtual idn_axi_if vif;
  idn_env_cfg cfg;
  byte unsigned mem[longint];
  err_rng_t errs[$];
  idn_mem_listener lis[$];
  longint cyc;

  rd_t rq[$];
  int cur_r;  // index in rq of the burst being returned, -1 none
  bit r_pend;  // a beat is presented and not yet taken
  wr_t wq[$];  // AWs waiting for data, in order
  axi_w_t wbuf[$];  // data beats ahead of their AW
  wr_t bq[$];  // complete bursts waiting for their response
  int cur_b;
  bit b_pend;
  axi_rsp_t rsp;
  // Statistics
  longint n_rd_bytes, n_wr_bytes, n_ar, n_aw;
  int unsigned max_rd_out, max_wr_out;
  int unsigned n_resp[2][4];  // [write][resp]

  function new(virtual idn_axi_if vif, idn_env_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    clear();
  endfunction

  function void clear();
    rq.delete();
    wq.delete();
    wbuf.delete();
    bq.delete();
    cur_r  = -1;
    r_pend = 0;
    cur_b  = -1;
    b_pend = 0;
    rsp    = '0;
  endfunction

  function void err(string msg);
    idn_env_log::err(name, msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------------------
  function void write_bytes(longint a, const ref byte unsigned d[], input int unsigned off = 0,
                            input int n = -1);
    if (n < 0) n = d.size() - off;
    for (int i = 0; i < n; i++) mem[a+i] = d[off+i];
  endfunction

  function void fill(longint a, int unsigned n, byte unsigned v);
    for (int unsigned i = 0; i < n; i++) mem[a+i] = v;
  endfunction

  function byte unsigned rd8(longint a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  function void add_err(longint lo, longint hi, logic [1:0] resp, bit on_rd, bit on_wr,
                        int count = -1);
    err_rng_t e;
    e.lo    = lo;
    e.hi    = hi;
    e.resp  = resp;
    e.on_rd = on_rd;
    e.on_wr = on_wr;
    e.count = count;
    errs.push_back(e);
  endfunction

  function logic [1:0] lookup_err(longint a, longint n, bit wr);
    foreach (errs[i]) begin
      if (errs[i].count == 0) continue;
      if (wr ? !errs[i].on_wr : !errs[i].on_rd) continue;
      if (a < errs[i].hi && a + n > errs[i].lo) begin
        if (errs[i].count > 0) errs[i].count--;
        return errs[i].resp;
      end
    end
    return IDN_AXI_OKAY;
  endfunction

  function int unsigned lat();
    if (cfg.fixed_lat) return cfg.fixed_lat_cyc;
    return $urandom_range(cfg.lat_max, cfg.lat_min);
  endfunction

  function bit chance(int unsigned pct);
    return pct >= 100 || $urandom_range(99, 0) < pct;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------------------
  task run();
    forever begin
      @(negedge vif.clk);
      cyc++;
      if (!vif.rst_n) begin
        clear();
        vif.rsp = rsp;
        continue;
      end
      take_handshakes();
      match_wdata();
      drive();
      vif.rsp = rsp;
    end
  endtask

  function void take_handshakes();
    if (vif.ar_fire) begin
      rd_t r;
      r.id   = vif.ar_q.id;
      r.addr = longint'(vif.ar_q.addr);
      r.len  = int'(vif.ar_q.len) + 1;
      r.beat = 0;
      r.due  = cyc + lat();
      r.resp = lookup_err(r.addr, r.len * WB, 0);
      n_ar++;
      foreach (rq[i]) if (rq[i].id == r.id) err($sformatf("read ID %0d reused", r.id));
      rq.push_back(r);
      if (rq.size() > max_rd_out) max_rd_out = rq.size();
      foreach (lis[i]) lis[i].on_ar(r.addr, r.len * WB, r.resp, cyc);
    end
    if (vif.aw_fire) begin
      wr_t w;
      w.id     = vif.aw_q.id;
      w.addr   = longint'(vif.aw_q.addr);
      w.len    = int'(vif.aw_q.len) + 1;
      w.got    = 0;
      w.aw_cyc = cyc;
      w.resp   = lookup_err(w.addr, w.len * WB, 1);
      w.wlo    = -1;
      w.whi    = 0;
      n_aw++;
      wq.push_back(w);
      if (wq.size() + bq.size() > max_wr_out) max_wr_out = wq.size() + bq.size();
      foreach (lis[i]) lis[i].on_aw(w.addr, w.len * WB, cyc);
    end
    if (vif.w_fire) wbuf.push_back(vif.w_q);
    if (vif.r_fire) begin
      if (!r_pend) err("R handshake with no beat presented");
      else begin
        r_pend = 0;
        n_rd_bytes += WB;
        rq[cur_r].beat++;
        if (rq[cur_r].beat == rq[cur_r].len) begin
          n_resp[0][rq[cur_r].resp]++;
          rq.delete(cur_r);
          cur_r = -1;
        end
      end
    end
    if (vif.b_fire) begin
      if (!b_pend) err("B handshake with no response presented");
      else begin
        wr_t w = bq[cur_b];
        b_pend = 0;
        n_resp[1][w.resp]++;
        bq.delete(cur_b);
        cur_b = -1;
        foreach (lis[i]) lis[i].on_b(w.addr, w.len * WB, w.resp, w.aw_cyc, cyc);
      end
    end
  endfunction

  function void match_wdata();
    while (wq.size() != 0 && wbuf.size() != 0) begin
      axi_w_t b = wbuf.pop_front();
      longint a = wq[0].addr + longint'(wq[0].got) * WB;
      if (wq[0].resp == IDN_AXI_OKAY)
        for (int i = 0; i < WB; i++) if (b.strb[i]) mem[a+i] = b.data[8*i+:8];
      for (int i = 0; i < WB; i++) begin
        if (b.strb[i] && (wq[0].wlo < 0 || a + i < wq[0].wlo)) wq[0].wlo = a + i;
        if (b.strb[i] && a + i + 1 > wq[0].whi) wq[0].whi = a + i + 1;
      end
      wq[0].got++;
      if (b.last != (wq[0].got == wq[0].len))
        err($sformatf(
            "WLAST %0d on beat %0d of %0d (AW %h)", b.last, wq[0].got, wq[0].len, wq[0].addr));
      if (wq[0].got == wq[0].len) begin
        wr_t w = wq.pop_front();
        w.due = cyc + lat();
        n_wr_bytes += w.len * WB;
        foreach (lis[i]) lis[i].on_wdata(w.addr, w.len * WB, w.wlo, w.whi, w.resp, w.aw_cyc, cyc);
        bq.push_back(w);
      end
    end
  endfunction

  function void drive();
    // Ready signals: random back-pressure; W accepted ahead of AW up to 64 beats.
    rsp.ar_ready = chance(cfg.ar_ready_pct);
    rsp.aw_ready = chance(cfg.aw_ready_pct);
    rsp.w_ready  = (wbuf.size() < 64) && chance(cfg.w_ready_pct);
    // Read data
    if (!r_pend) begin
      if (cur_r >= 0 && cfg.interleave && $urandom_range(3, 0) == 0) cur_r = -1;
      if (cur_r < 0) cur_r = pick_rd();
      if (cur_r >= 0 && chance(cfg.r_valid_pct)) begin
        rd_t r = rq[cur_r];
        longint a = r.addr + longint'(r.beat) * WB;
        rsp.r.id   = CFG.AXI_IDW'(r.id);
        rsp.r.resp = r.resp;
        rsp.r.last = (r.beat + 1 == r.len);
        for (int i = 0; i < WB; i++) rsp.r.data[8*i+:8] = rd8(a + i);
        rsp.r_valid = 1;
        r_pend = 1;
      end else begin
        rsp.r_valid = 0;
        if (cur_r >= 0 && rq[cur_r].beat == 0) cur_r = -1;
      end
    end
    // Write responses
    if (!b_pend) begin
      cur_b = pick_b();
      if (cur_b >= 0 && chance(cfg.b_valid_pct)) begin
        rsp.b.id = CFG.AXI_IDW'(bq[cur_b].id);
        rsp.b.resp = bq[cur_b].resp;
        rsp.b_valid = 1;
        b_pend = 1;
      end else begin
        rsp.b_valid = 0;
        cur_b = -1;
      end
    end
  endfunction

  // A read burst whose latency has elapsed: the oldest, or a random one out of order. A
  // burst already started continues first unless beats may interleave.
  function int pick_rd();
    int c[$];
    if (!cfg.interleave) foreach (rq[i]) if (rq[i].beat != 0) return i;
    foreach (rq[i]) begin
      if (rq[i].due <= cyc) c.push_back(i);
      if (!cfg.ooo && c.size() != 0) break;
    end
    if (c.size() == 0) return -1;
    return cfg.ooo ? c[$urandom_range(c.size()-1, 0)] : c[0];
  endfunction

  function int pick_b();
    int c[$];
    foreach (bq[i]) begin
      if (bq[i].due <= cyc) c.push_back(i);
      if (!cfg.ooo && c.size() != 0) break;
    end
    if (c.size() == 0) return -1;
    return cfg.ooo ? c[$urandom_range(c.size()-1, 0)] : c[0];
  endfunction

  function int unsigned outstanding();
    return rq.size() + wq.size() + bq.size();
  endfunction
endclass
