// tb_fe_sched: die scheduler, DMA and recovery engine stub of the front-end testbench.
// Function: takes every command, checks it against the reference decode of its
//   descriptor (only valid descriptors, each once) and that no die holds more than
//   DIE_Q_DEPTH commands (the credit rule); serves each die's queue in order after a
//   random delay (a held die is not served) and returns one credit per served command.
//   For each served command it looks up the scatter list (checked against the
//   descriptor, fixed latency, in order) and then sends a completion request with random
//   status and result fields, which the firmware model later compares with the entry.
// Latency, handshakes: drives after each rising edge, samples at the edge.
class tb_fe_sched;
  typedef struct {
    int unsigned     tag;
    longint unsigned t;
  } q_t;

  virtual tb_fe_if vif;
  tb_fe_fw         fw;
  int unsigned     dly_min                                                           = 1;
  int unsigned     dly_max                                                           = 60;
  int unsigned     req_pct                                                           = 60;
  int              hold_die                                                          = -1;
  q_t              dq        [NDIES]                                            [$];
  int unsigned     done_q    [    $];
  int unsigned     cpl_q     [    $];
  int unsigned     sgl_pend  [    $];
  longint unsigned sgl_time  [    $];
  int              sgl_lat                                                           = -1;
  bit              sgl_act;
  int unsigned     sgl_cur;
  bit              cpl_act;
  idn_cpl_req_t    cpl_cur;
  longint unsigned now;
  int unsigned     n_cmd;
  int unsigned     n_cmd_ring[  NSQ];
  int unsigned     disp_log  [    $];  // ring of each command in dispatch order

  function new(virtual tb_fe_if vif, tb_fe_fw fw);
    this.vif = vif;
    this.fw  = fw;
  endfunction

  function bit idle();
    for (int d = 0; d < NDIES; d++) if (dq[d].size() > 0) return 0;
    return (done_q.size() == 0) && (cpl_q.size() == 0) && (sgl_pend.size() == 0) &&
        !sgl_act && !cpl_act;
  endfunction

  function void take_cmd(idn_cmd_t c);
    int unsigned tag;
    idn_cmd_t    r;
    q_t          e;
    tag = c.tag;
    if (!fw.rec.exists(tag)) tb_fail($sformatf("command for unknown tag %0d", tag));
    if (fw.rec[tag].invalid) tb_fail($sformatf("invalid descriptor tag %0d dispatched", tag));
    if (fw.rec[tag].dispatched) tb_fail($sformatf("tag %0d dispatched twice", tag));
    r = ref_cmd(fw.rec[tag].d);
    if (c != r) tb_fail($sformatf("tag %0d: command %h, reference %h", tag, c, r));
    fw.rec[tag].dispatched = 1;
    if (dq[c.die].size() >= CFG.DIE_Q_DEPTH) begin
      tb_fail($sformatf("die %0d: command beyond its %0d credits", c.die, CFG.DIE_Q_DEPTH));
    end
    e.tag = tag;
    e.t   = now + dly_min + $urandom_range(dly_max - dly_min);
    dq[c.die].push_back(e);
    n_cmd++;
    n_cmd_ring[fw.rec[tag].ring]++;
    disp_log.push_back(fw.rec[tag].ring);
  endfunction

  function void check_sgl(idn_sgl_t s);
    int unsigned tag;
    int          lat;
    idn_desc_t   d;
    if (sgl_pend.size() == 0) tb_fail("scatter list response without a request");
    tag = sgl_pend.pop_front();
    lat = int'(now - sgl_time.pop_front());
    if (sgl_lat < 0) sgl_lat = lat;
    if (lat != sgl_lat) tb_fail($sformatf("scatter list latency %0d, was %0d", lat, sgl_lat));
    d = fw.rec[tag].d;
    if (s.sect_mask != d.hdr.sect_mask || s.seg != d.seg) begin
      tb_fail($sformatf("tag %0d: scatter list differs from the descriptor", tag));
    end
    cpl_q.push_back(tag);
  endfunction

  function idn_cpl_req_t random_cpl(int unsigned tag);
    idn_cpl_req_t c;
    int unsigned  p;
    c             = '0;
    p             = $urandom_range(99);
    c.tag         = 8'(tag);
    c.status      = (p < 60) ? IDN_ST_OK : idn_status_e'(2 + $urandom_range(6));
    c.result      = $urandom();
    c.erased_mask = $urandom();
    c.tot_cbits   = 16'($urandom());
    c.max_cbits   = 8'($urandom());
    c.retries     = 8'($urandom_range(15));
    return c;
  endfunction

  task run();
    logic [NDIES-1:0] credit;
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        foreach (dq[d]) dq[d].delete();
        done_q.delete();
        cpl_q.delete();
        sgl_pend.delete();
        sgl_time.delete();
        sgl_act = 0;
        cpl_act = 0;
        vif.cmd_credit    <= '0;
        vif.sgl_valid     <= 1'b0;
        vif.cpl_req_valid <= 1'b0;
        continue;
      end
      if (vif.cmd_valid) take_cmd(vif.cmd);
      credit = '0;
      for (int d = 0; d < NDIES; d++) begin
        if (dq[d].size() > 0 && dq[d][0].t <= now && d != hold_die) begin
          done_q.push_back(dq[d].pop_front().tag);
          credit[d] = 1'b1;
        end
      end
      if (vif.sgl_rvalid) check_sgl(vif.sgl);
      if (sgl_act && vif.sgl_ready) begin
        sgl_pend.push_back(sgl_cur);
        sgl_time.push_back(now);
        sgl_act = 0;
      end
      if (!sgl_act && done_q.size() > 0 && $urandom_range(99) < req_pct) begin
        sgl_cur = done_q.pop_front();
        sgl_act = 1;
      end
      if (cpl_act && vif.cpl_req_ready) begin
        fw.sent[cpl_cur.tag] = cpl_cur;
        cpl_act = 0;
      end
      if (!cpl_act && cpl_q.size() > 0 && $urandom_range(99) < req_pct) begin
        cpl_cur = random_cpl(cpl_q.pop_front());
        cpl_act = 1;
      end
      vif.cmd_credit    <= credit;
      vif.sgl_valid     <= sgl_act;
      vif.sgl_tag       <= 8'(sgl_cur);
      vif.cpl_req_valid <= cpl_act;
      vif.cpl_req       <= cpl_cur;
    end
  endtask
endclass
