// tb_idn_xor_rdo: unit test of the XOR read-out unit (idn_xor_rdo).
// Function: posts random XOR read-outs (context, sector mask within the planes, a scatter
//   list of random segments covering the selected sectors), answers the scatter-list lookup
//   two cycles after its request (as the tag table does), takes the context read request
//   and then plays the XOR engine's read-out stream (every word of the context in context
//   order with last on the final one, or, for a poisoned context, one beat with poison and
//   last), with random back-pressure on every port and random write-response latency and
//   errors. Expected values from the interface chapter: the k-th selected sector's words
//   land at host offset k * S through the list, nothing else is written, the completion is
//   XOR_POISONED (nothing written), AXI_ERR after an error response, OK otherwise.
//   Tests (+test=): rdo_rand; rdo_abort, the same read-outs with aborts: a request marked
//   aborted by the front end (no lookup, no read request, nothing written), an abort of the
//   tag at a random cycle from the request's take on (ABORTED when it came before the
//   completion request; the stream still consumed to its end, every byte written at its
//   place) and aborts of other tags (no effect). Cycle watchdog (+cycles=).
// Latency, handshakes: drives after each rising edge, samples at the edge.
`include "idn_typedefs.svh"
module tb_idn_xor_rdo;
  import idn_pkg::*;
  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned WB = CFG.AXI_DW / 8;
  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned DWORDS = idn_data_words(CFG);
  localparam int unsigned SECTS = CFG.PLANES * SPP;
  localparam int unsigned NCTX = idn_xor_ctxs(CFG);

  logic clk = 1'b0;
  always #1250 clk = ~clk;
  logic rst_n;

  idn_xro_req_t req;
  logic req_valid, req_ready;
  idn_tag_t sgl_tag;
  logic sgl_valid, sgl_ready;
  idn_sgl_t sgl;
  logic sgl_rvalid;
  logic [IDN_XCTX_W-1:0] xrd_ctx;
  logic xrd_valid, xrd_ready;
  idn_xor_ro_t ro;
  logic [CFG.AXI_DW-1:0] ro_data;
  logic ro_valid, ro_ready;
  mem_req_t wr_req;
  logic wr_req_valid, wr_req_ready;
  mem_wdat_t wr_dat;
  logic wr_dat_valid, wr_dat_ready;
  mem_wrsp_t wr_rsp;
  logic wr_rsp_valid, wr_rsp_ready;
  idn_cpl_req_t cpl;
  logic cpl_valid, cpl_ready;
  logic abort_valid;
  idn_tag_t abort_tag;

  idn_xor_rdo #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_i         (req),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .abort_valid_i (abort_valid),
      .abort_tag_i   (abort_tag),
      .sgl_tag_o     (sgl_tag),
      .sgl_valid_o   (sgl_valid),
      .sgl_ready_i   (sgl_ready),
      .sgl_i         (sgl),
      .sgl_valid_i   (sgl_rvalid),
      .xrd_ctx_o     (xrd_ctx),
      .xrd_valid_o   (xrd_valid),
      .xrd_ready_i   (xrd_ready),
      .ro_i          (ro),
      .ro_data_i     (ro_data),
      .ro_valid_i    (ro_valid),
      .ro_ready_o    (ro_ready),
      .wr_req_o      (wr_req),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready),
      .wr_dat_o      (wr_dat),
      .wr_dat_valid_o(wr_dat_valid),
      .wr_dat_ready_i(wr_dat_ready),
      .wr_rsp_i      (wr_rsp),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_ready_o(wr_rsp_ready),
      .cpl_o         (cpl),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   (cpl_ready)
  );

  string name;
  int unsigned max_cycles;
  longint unsigned cycle;
  int errors;

  function automatic void fail(string why);
    errors++;
    $display("IDN-TEST FAIL %s %s (cycle %0d)", name, why, cycle);
    $fatal(1, "read-out test failed");
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
  end

  // Current read-out (one at a time: the unit takes the next after the completion)
  idn_xro_req_t cur;
  idn_sgl_t cur_sgl;
  bit cur_poison;
  logic [CFG.AXI_DW-1:0] ctx_img[SECTS*DWORDS];
  byte unsigned host[longint unsigned];  // bytes written
  int unsigned n_err_inj;
  int unsigned bp;  // percent of cycles a ready is low
  int unsigned n_done, n_poison, n_axierr, n_bytes;
  int unsigned n_ab_flag, n_ab_pulse, n_ab_late, n_ab_other;
  // Abort of the current read-out: marked by the front end, or a pulse of its tag from the
  // take until the completion request (applied), or later (not applied).
  bit taken, cpl_seen, ab_applied, n_lookups, n_reads, ab_sent;
  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) taken = 1;
      if (abort_valid && (abort_tag == cur.tag) && taken && !cpl_seen) ab_applied = 1;
      if (cpl_valid) cpl_seen = 1;
      if (sgl_valid && sgl_ready) n_lookups = 1;
      if (xrd_valid && xrd_ready) n_reads = 1;
    end
  end

  // Scatter list of n_units 64-byte units (random segment lengths, sometimes one more).
  function automatic idn_sgl_t gen_sgl(int unsigned n_units, idn_smask_t mask);
    idn_sgl_t s;
    int unsigned left;
    int unsigned j;
    longint unsigned a;
    s = '0;
    s.sect_mask = mask;
    left = n_units;
    j = 0;
    a = 64'h10_0000 + 64'h1_0000 * $urandom_range(255);
    while (left > 0) begin
      int unsigned n;
      n = 1 + $urandom_range(((left < 64) ? left : 64) - 1);
      if (left - n > 64 * (IDN_SEGS - 1 - j)) n = left - 64 * (IDN_SEGS - 1 - j);
      s.seg[j].len  = IDN_SEG_LEN_W'(n);
      s.seg[j].addr = IDN_SEG_ADDR_W'((a >> 6) + 68 * j + $urandom_range(3));  // disjoint
      left -= n;
      j++;
    end
    return s;
  endfunction

  // Host address of byte o of the list.
  function automatic longint unsigned sgl_addr(idn_sgl_t s, int unsigned o);
    int unsigned u;
    u = o / 64;
    for (int j = 0; j < IDN_SEGS; j++) begin
      if (u < s.seg[j].len) return (longint'(s.seg[j].addr) + u) * 64 + o % 64;
      u -= s.seg[j].len;
    end
    fail("offset beyond the list");
    return 0;
  endfunction

  // Scatter-list responder: two cycles after the accepted request.
  int unsigned sgl_pipe[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      sgl_ready  <= 1'b0;
      sgl_rvalid <= 1'b0;
    end else begin
      sgl_rvalid <= 1'b0;
      if (sgl_valid && sgl_ready) begin
        if (sgl_tag != cur.tag) fail("scatter list of another tag");
        sgl_pipe.push_back(2);
      end
      foreach (sgl_pipe[i]) sgl_pipe[i]--;
      if (sgl_pipe.size() > 0 && sgl_pipe[0] == 0) begin
        void'(sgl_pipe.pop_front());
        sgl_rvalid <= 1'b1;
        sgl <= cur_sgl;
      end
      sgl_ready <= ($urandom_range(99) >= bp);
    end
  end

  // Read request, then the engine's read-out stream.
  bit streaming;
  int unsigned ro_k;
  always @(posedge clk) begin
    if (!rst_n) begin
      xrd_ready <= 1'b0;
      ro_valid  <= 1'b0;
      streaming = 0;
    end else begin
      if (xrd_valid && xrd_ready) begin
        if (32'(xrd_ctx) != 32'(cur.ctx)) fail("read request of another context");
        if (streaming) fail("second read request");
        streaming = 1;
        ro_k = 0;
      end
      if (ro_valid && ro_ready) begin
        if (ro.last) streaming = 0;
        ro_k++;
      end
      if (streaming && (!ro_valid || ro_ready) && $urandom_range(99) >= bp / 2) begin
        ro_valid <= 1'b1;
        ro       <= '0;
        if (cur_poison) begin
          ro.poison <= 1'b1;
          ro.last   <= 1'b1;
          ro_data   <= '0;
        end else begin
          ro.sect <= idn_sect_t'(ro_k / DWORDS);
          ro.word <= IDN_BWORD_W'(ro_k % DWORDS);
          ro.last <= (ro_k == SECTS * DWORDS - 1);
          ro_data <= ctx_img[ro_k];
        end
      end else if (ro_valid && ro_ready) begin
        ro_valid <= 1'b0;
      end
      xrd_ready <= ($urandom_range(99) >= bp);
    end
  end

  // AXI write sink: requests in order, their beats, responses after a random delay.
  mem_req_t aw_q[$];
  int unsigned beat_n;
  longint unsigned b_due[$];
  bit b_err[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_dat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      beat_n = 0;
    end else begin
      wr_rsp_valid <= 1'b0;
      if (wr_req_valid && wr_req_ready) begin
        if (cur_poison) fail("write of a poisoned read-out");
        if (wr_req.beats == 0 || 32'(wr_req.beats) * WB > 4096) fail("write length");
        if (wr_req.addr % WB != 0) fail("unaligned write");
        aw_q.push_back(wr_req);
      end
      if (wr_dat_valid && wr_dat_ready) begin
        longint unsigned a;
        if (aw_q.size() == 0) fail("write data before its request");
        a = aw_q[0].addr + longint'(beat_n) * WB;
        if (wr_dat.strb != '1) fail("partial strobes");
        for (int b = 0; b < WB; b++) begin
          if (host.exists(a + b)) fail($sformatf("address %h written twice", a + b));
          host[a+b] = wr_dat.data[8*b+:8];
        end
        beat_n++;
        if (wr_dat.last != (beat_n == aw_q[0].beats)) fail("last flag");
        if (beat_n == aw_q[0].beats) begin
          void'(aw_q.pop_front());
          beat_n = 0;
          b_due.push_back(cycle + 2 + $urandom_range(30));
          b_err.push_back($urandom_range(99) < 3);
        end
      end
      if (b_due.size() > 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        wr_rsp_valid <= 1'b1;
        wr_rsp       <= '0;
        wr_rsp.err   <= b_err.pop_front();
      end
      wr_req_ready <= ($urandom_range(99) >= bp);
      wr_dat_ready <= ($urandom_range(99) >= bp);
    end
  end

  // Injected errors, counted when the response is presented.
  always @(posedge clk) if (rst_n && wr_rsp_valid && wr_rsp.err) n_err_inj++;

  task automatic one_readout(int unsigned tag, int unsigned ab_mode);
    idn_smask_t allowed;
    idn_smask_t mask;
    int unsigned nsec;
    int unsigned exp_err;
    longint unsigned t0;  // start of the read-out (for a waveform)
    idn_cpl_req_t got;
    allowed = '0;
    for (int p = 0; p < CFG.PLANES; p++) allowed |= idn_smask_t'((1 << SPP) - 1) << (16 * p);
    mask = idn_smask_t'($urandom()) & allowed;
    if ($urandom_range(4) == 0) mask = allowed;
    if (mask == '0) mask = allowed & ~(allowed - 1);
    nsec = $countones(mask);
    cur.tag = idn_tag_t'(tag);
    cur.ctx = IDN_XCTX_W'($urandom_range(NCTX - 1));
    cur.sect_mask = mask;
    // Sometimes a unit more than needed (a list never exceeds eight full segments).
    cur_sgl = gen_sgl(
        nsec * CFG.SECTOR_BYTES / 64 + ((($urandom_range(
            3
        ) == 0) && (nsec * CFG.SECTOR_BYTES / 64 < IDN_SEGS * 64)) ? 1 : 0),
        mask
    );
    cur_poison = ($urandom_range(99) < 15);
    foreach (ctx_img[i]) begin
      for (int b = 0; b < CFG.AXI_DW / 32; b++) ctx_img[i][32*b+:32] = $urandom();
    end
    host.delete();
    exp_err = n_err_inj;
    cur.aborted = (ab_mode == 1);
    // Inputs change at the falling edge; a handshake seen there happens at the next rise.
    // The monitor's flags are reset there too, clear of the previous completion's edge.
    @(negedge clk);
    taken      = 0;
    cpl_seen   = 0;
    ab_applied = 0;
    n_lookups  = 0;
    n_reads    = 0;
    ab_sent    = (ab_mode < 2);
    req        = cur;
    req_valid  = 1'b1;
    if (ab_mode >= 2) begin
      // An abort pulse at a random cycle from the take on (mode 3: of another tag)
      fork
        begin
          repeat ($urandom_range(600)) @(negedge clk);
          abort_valid = 1'b1;
          abort_tag   = (ab_mode == 3) ? idn_tag_t'(tag + 1) : cur.tag;
          @(negedge clk);
          abort_valid = 1'b0;
          ab_sent = 1;
        end
      join_none
    end
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    t0 = cycle;
    while (!(cpl_valid && cpl_ready)) @(negedge clk);
    got = cpl;
    @(posedge clk);
    while (!ab_sent) @(negedge clk);
    // Completion (as taken)
    if (got.tag != cur.tag) fail("completion of another tag");
    if (cur.aborted || ab_applied) begin
      if (got.status != IDN_ST_ABORTED) fail($sformatf("status %0d, aborted", got.status));
      if (cur.aborted && (n_lookups || n_reads || (host.size() != 0))) begin
        fail("a read-out marked aborted looked up its list, read or wrote");
      end
      // What was written is at its place (the bytes of the selected sectors only).
      begin
        int unsigned k;
        int unsigned found;
        k = 0;
        found = 0;
        for (int s = 0; s < SECTS; s++) begin
          idn_sect_t bit_i;
          bit_i = idn_sect_to_bit(SPP, idn_sect_t'(s));
          if (!mask[bit_i]) continue;
          for (int o = 0; o < CFG.SECTOR_BYTES; o++) begin
            longint unsigned a;
            a = sgl_addr(cur_sgl, k * CFG.SECTOR_BYTES + o);
            if (host.exists(a)) begin
              found++;
              if (cur_poison || (host[a] != ctx_img[s*DWORDS+o/WB][8*(o%WB)+:8]))
                fail($sformatf("aborted: sector %0d byte %0d wrong", s, o));
            end
          end
          k++;
        end
        if (found != host.size()) fail("aborted: bytes written outside the selected sectors");
      end
      if (cur.aborted) n_ab_flag++;
      else n_ab_pulse++;
    end else if (cur_poison) begin
      if (got.status != IDN_ST_XOR_POISONED) fail($sformatf("status %0d, poisoned", got.status));
      if (host.size() != 0) fail("bytes written for a poisoned context");
      n_poison++;
    end else begin
      idn_status_e want;
      want = (n_err_inj != exp_err) ? IDN_ST_AXI_ERR : IDN_ST_OK;
      if (got.status != want)
        fail($sformatf(
             "status %0d, expected %0d (abort mode %0d taken %0d cpl %0d)",
             got.status,
             want,
             ab_mode,
             taken,
             cpl_seen
             ));
      if (want == IDN_ST_AXI_ERR) n_axierr++;
      // Every byte of every selected sector, at its place; nothing else.
      begin
        int unsigned k;
        k = 0;
        for (int s = 0; s < SECTS; s++) begin
          idn_sect_t bit_i;
          bit_i = idn_sect_to_bit(SPP, idn_sect_t'(s));
          if (!mask[bit_i]) continue;
          for (int o = 0; o < CFG.SECTOR_BYTES; o++) begin
            longint unsigned a;
            byte unsigned e;
            a = sgl_addr(cur_sgl, k * CFG.SECTOR_BYTES + o);
            e = ctx_img[s*DWORDS+o/WB][8*(o%WB)+:8];
            if (!host.exists(a)) fail($sformatf("sector %0d byte %0d not written", s, o));
            else if (host[a] != e)
              fail($sformatf("sector %0d byte %0d: %h, expected %h", s, o, host[a], e));
          end
          k++;
        end
        if (host.size() != nsec * CFG.SECTOR_BYTES) begin
          fail($sformatf("%0d bytes written, %0d expected", host.size(), nsec * CFG.SECTOR_BYTES));
        end
        n_bytes += host.size();
      end
    end
    if (streaming) fail("read-out stream not consumed");
    if ((ab_mode == 2) && !ab_applied) n_ab_late++;
    if (ab_mode == 3) n_ab_other++;
    n_done++;
  endtask

  initial begin
    int unsigned seed;
    int unsigned n;
    string test;
    if (!$value$plusargs("name=%s", name)) name = "xor_rdo";
    if (!$value$plusargs("test=%s", test)) test = "rdo_rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));
    rst_n       = 1'b0;
    req_valid   = 1'b0;
    req         = '0;
    cpl_ready   = 1'b0;
    abort_valid = 1'b0;
    abort_tag   = '0;
    bp          = 30;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if ((test != "rdo_rand") && (test != "rdo_abort")) fail({"unknown test ", test});
    fork
      forever begin
        @(posedge clk);
        cpl_ready <= ($urandom_range(99) >= bp);
      end
    join_none
    n = 60;
    for (int i = 0; i < n; i++) begin
      bp = (i < n / 2) ? 0 : 40;
      one_readout(i % CFG.NUM_TAGS, (test == "rdo_abort") ? $urandom_range(3) : 0);
    end
    if (test == "rdo_abort") begin
      $display("xor rdo: aborts: %0d marked, %0d applied, %0d after completion, %0d of other tags",
               n_ab_flag, n_ab_pulse, n_ab_late, n_ab_other);
      if (n_ab_flag == 0 || n_ab_pulse < 4 || n_ab_other == 0) fail("too few aborts of each kind");
    end
    if (n_poison == 0 || n_axierr == 0) fail("no poisoned or no AXI-error read-out");
    $display("xor rdo: %0d read-outs, %0d poisoned, %0d with a write error, %0d bytes checked",
             n_done, n_poison, n_axierr, n_bytes);
    $display("IDN-TEST PASS %s", name);
    $finish;
  end
endmodule
