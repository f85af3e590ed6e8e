// lane_test: the lane test. Builds a job list from the vector files (single t, t changing
//   every job, or back-to-back at full rate), drives the jobs, models the buffer, and
//   checks every result against the galois vectors: spare area (tag, CRC, parity, zero
//   pad) bit for bit, syndromes, clean flag, CRC-32 and stored metadata of every received
//   area. Measures cycles per sector and the syndrome latency.
class lane_test;
  localparam idn_pkg::idn_cfg_t CFG = lane_tb_pkg::CFG;
  localparam int unsigned S = CFG.SECTOR_BYTES;
  localparam int unsigned WB = CFG.AXI_DW / 8;
  localparam int unsigned BB = CFG.LANE_W / 8;

  typedef struct {
    bit       enc;
    lane_case c;
    int       slot;
  } job_t;

  virtual lane_if vif;
  string name;
  string mode;
  lane_buf_model bufm;
  lane_case cases[int][$];  // t -> cases
  job_t jobs[$];
  job_t exp_dec[$];
  job_t exp_enc[$];
  int n_dec;
  int n_enc;
  int errors;
  int ready_pct;
  longint cyc;
  longint probe_cyc[$];
  longint dec_acc_cyc[$];
  longint enc_acc_cyc[$];
  longint lat_blk_max;
  longint lat_word_max;
  bit abort;  // reset under traffic: stop driving
  bit long_stalls;  // result ports held off for hundreds of cycles
  int stall_cnt;

  function new(virtual lane_if vif, string name, string mode);
    this.vif = vif;
    this.name = name;
    this.mode = mode;
    errors = 0;
    lat_blk_max = 0;
    lat_word_max = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $display("IDN-TEST FAIL %s %s", name, msg);
    $fatal(1, "lane test failed");
  endfunction

  function void load(string dir, int ts[$]);
    foreach (ts[i]) begin
      string f;
      lane_case q[$];
      f = $sformatf("%s/bch_m%0d_s%0d_t%0d.txt", dir, CFG.GF_M, S, ts[i]);
      lane_vec_reader::load(f, q);
      cases[ts[i]] = q;
    end
  endfunction

  function idn_codec_pkg::idn_lane_job_t make_job(job_t j, int k);
    idn_codec_pkg::idn_lane_job_t lj;
    lj = '0;
    lj.enc = j.enc;
    if (j.enc) begin
      lj.encj.slot = idn_pkg::idn_slot_t'(j.slot);
      lj.encj.tag  = idn_pkg::idn_tag_t'(k);
      lj.encj.sect = idn_pkg::idn_sect_t'(k);
      lj.encj.t    = idn_pkg::idn_t_t'(j.c.t);
      lj.encj.atag = j.c.atag;
    end else begin
      lj.dec.slot     = idn_pkg::idn_slot_t'(j.slot);
      lj.dec.tag      = idn_pkg::idn_tag_t'(k);
      lj.dec.sect     = idn_pkg::idn_sect_t'(k);
      lj.dec.t        = idn_pkg::idn_t_t'(j.c.t);
      lj.dec.zero_cnt = idn_pkg::IDN_ZCNT_W'($urandom);
      lj.dec.atag     = j.c.atag;
      lj.dec.ch       = idn_pkg::IDN_CH_W'($urandom);
    end
    return lj;
  endfunction

  // Job lists. single: every case of one t encoded and decoded, in random order.
  // mix: t differs from the previous job's every time, encode and decode mixed.
  // rate: decode jobs back to back, then encode jobs back to back, no back-pressure.
  function void build(int ts[$], int njobs);
    job_t j;
    int   last_t = -1;
    if (mode == "single") begin
      foreach (cases[ts[0]][i]) begin
        j.c   = cases[ts[0]][i];
        j.enc = 1'b1;
        jobs.push_back(j);
        j.enc = 1'b0;
        jobs.push_back(j);
      end
      jobs.shuffle();
    end else if (mode == "mix") begin
      for (int k = 0; k < njobs; k++) begin
        int t;
        do t = ts[$urandom_range(ts.size()-1)]; while (t == last_t && ts.size() > 1);
        last_t = t;
        j.c = cases[t][$urandom_range(cases[t].size()-1)];
        j.enc = $urandom_range(1);
        jobs.push_back(j);
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        foreach (cases[ts[0]][i]) begin
          j.c   = cases[ts[0]][i];
          j.enc = (r == 1);
          jobs.push_back(j);
        end
      end
    end
    foreach (jobs[k]) begin
      jobs[k].slot = k;
      if (jobs[k].enc) bufm.put_bytes(k, jobs[k].c.area, S, 1'b1);
      else bufm.put_bytes(k, jobs[k].c.rx, jobs[k].c.rx.size(), 1'b1);
    end
  endfunction

  task drive();
    vif.job_valid = 1'b0;
    wait (vif.rst_n);
    foreach (jobs[k]) begin
      @(negedge vif.clk);
      if (abort) break;
      // The previous job was taken at the last rising edge: no offer during the gap, or the
      // lane would take that job a second time.
      vif.job_valid = 1'b0;
      while (mode == "single" && $urandom_range(9) == 0) @(negedge vif.clk);
      vif.job = make_job(jobs[k], k);
      vif.job_valid = 1'b1;
      if (jobs[k].enc) exp_enc.push_back(jobs[k]);
      else exp_dec.push_back(jobs[k]);
      while (!vif.job_ready && !abort) @(negedge vif.clk);
      // accepted at the next rising edge
    end
    @(negedge vif.clk);
    vif.job_valid = 1'b0;
  endtask

  function void check_syn(job_t j);
    lane_case c = j.c;
    idn_pkg::idn_dec_ctx_t ctx;
    bit all_zero = 1'b1;
    ctx = vif.syn.ctx;
    if (int'(ctx.job.slot) != j.slot || int'(ctx.job.t) != c.t || ctx.job.atag != c.atag)
      fail($sformatf("syn for slot %0d carries job slot %0d t %0d", j.slot, ctx.job.slot, ctx.job.t
           ));
    for (int i = 0; i < 2 * CFG.T_MAX; i++) begin
      int unsigned want = (i < 2 * c.t) ? c.syn[i] : 0;
      if (int'(vif.syn.syn[i]) != want)
        fail($sformatf(
             "t %0d case %0d S_%0d = %h, expected %h", c.t, c.id, i + 1, vif.syn.syn[i], want));
      if (want != 0) all_zero = 1'b0;
    end
    if (ctx.clean != all_zero)
      fail($sformatf("t %0d case %0d clean %0b, expected %0b", c.t, c.id, ctx.clean, all_zero));
    if (ctx.crc_calc != lane_case::crc32(c.rx, S + 4))
      fail($sformatf(
           "t %0d case %0d crc_calc %h, expected %h",
           c.t,
           c.id,
           ctx.crc_calc,
           lane_case::crc32(
               c.rx, S + 4
           )
           ));
    if (ctx.crc_stored != lane_case::le32(
            c.rx, S + 4
        ) || ctx.atag_stored != lane_case::le32(
            c.rx, S
        ))
      fail($sformatf(
           "t %0d case %0d stored metadata %h %h", c.t, c.id, ctx.crc_stored, ctx.atag_stored));
    n_dec++;
  endfunction

  function void check_enc(job_t j);
    lane_case c = j.c;
    int a = c.area.size();
    int words = (a + WB - 1) / WB;
    if (int'(vif.enc_done.slot) != j.slot)
      fail($sformatf("enc_done slot %0d, expected %0d", vif.enc_done.slot, j.slot));
    for (int b = S; b < words * WB; b++) begin
      byte unsigned want = (b < a) ? c.area[b] : 8'h00;
      byte unsigned got = bufm.get_byte(j.slot, b);
      if (got != want) begin
        string d = "";
        for (int x = S; x < words * WB; x++)
        d = {d, $sformatf(" %h/%h", bufm.get_byte(j.slot, x), (x < a) ? c.area[x] : 8'h00)};
        $display("spare got/expected:%s", d);
      end
      if (got != want)
        fail($sformatf("t %0d case %0d spare byte %0d = %h, expected %h", c.t, c.id, b, got, want));
    end
    for (int b = 0; b < S; b++) begin
      if (bufm.get_byte(j.slot, b) != c.area[b]) fail($sformatf("data byte %0d changed", b));
    end
    n_enc++;
  endfunction

  // Result monitors (falling edge: a transfer happens at the next rising edge).
  task monitor();
    vif.syn_ready = 1'b0;
    vif.enc_done_ready = 1'b0;
    forever begin
      @(negedge vif.clk);
      cyc++;
      if (vif.probe_last_blk) probe_cyc.push_back(cyc);
      if (stall_cnt > 0) begin
        stall_cnt--;
        vif.syn_ready = 1'b0;
        vif.enc_done_ready = 1'b0;
      end else begin
        if (long_stalls && $urandom_range(999) < 3) stall_cnt = $urandom_range(600, 100);
        vif.syn_ready = ($urandom_range(99) < ready_pct);
        vif.enc_done_ready = ($urandom_range(99) < ready_pct);
      end
      if (vif.syn_valid && vif.syn_ready) begin
        job_t j;
        if (exp_dec.size() == 0) fail("syn_valid without a decode job");
        j = exp_dec.pop_front();
        check_syn(j);
        dec_acc_cyc.push_back(cyc);
      end
      if (vif.enc_done_valid && vif.enc_done_ready) begin
        job_t j;
        if (exp_enc.size() == 0) fail("enc_done without an encode job");
        j = exp_enc.pop_front();
        check_enc(j);
        enc_acc_cyc.push_back(cyc);
      end
    end
  endtask

  // Syndrome latency: first cycle of syn_valid after the last block entered the sections.
  task latency();
    bit prev = 1'b0;
    int k = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.syn_valid && !prev) begin
        longint lb;
        longint lw;
        if (probe_cyc.size() == 0) fail("syn_valid before the last block");
        lb = cyc - probe_cyc.pop_front();
        if (lb > lat_blk_max) lat_blk_max = lb;
        lw = cyc - bufm.last_rsp_cycle[int'(vif.syn.ctx.job.slot)];
        if (lw > lat_word_max) lat_word_max = lw;
        k++;
      end
      prev = vif.syn_valid && !vif.syn_ready;
    end
  endtask

  // Reset under traffic: everything in flight is lost; the job list runs again afterwards.
  function void flush();
    exp_dec.delete();
    exp_enc.delete();
    probe_cyc.delete();
    bufm.pipe_data.delete();
    bufm.pipe_due.delete();
    n_dec = 0;
    n_enc = 0;
  endfunction

  function real per_sector(longint acc[$]);
    if (acc.size() < 3) return 0.0;
    return real'(acc[acc.size()-1] - acc[1]) / real'(acc.size() - 2);
  endfunction
endclass
