// tb_chan_smoke: smoke bench of one channel (idn_chan) against a trivial die stub.
// Function: programs one page (three of the plane's sectors, one unselected position in
//   between, sent as FFh fill: the change write column entry is disabled) from buffer
//   slots, checks the bytes that reached the die against a bit-serial model of the
//   scrambler, reads the page back into other slots and checks the decode
//   jobs (slot, sector, zero count, address tag) and the descrambled slot contents, then
//   reads the die's ID. Not a full test: the channel tests use the PHY and die models.
// Latency, handshakes: the stub answers data-out requests LAT cycles later, drives R/B#
//   low while busy, and returns status E0h when ready.
`include "idn_typedefs.svh"

module tb_chan_smoke;

  import idn_pkg::*;

  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned B = CFG.PHY_BEATS;
  localparam int unsigned D = CFG.DIES_PER_CH;
  localparam int unsigned WB = CFG.AXI_DW / 8;
  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned T = CFG.T_MIN;
  localparam int unsigned A = idn_area_bytes(CFG, T);
  localparam int unsigned T_DQ = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;  // DQ-busy phase
  localparam int unsigned PAGE_MAX = 20000;
  localparam int unsigned LAT = 4;
  localparam int unsigned T_BUSY = 300;
  localparam int unsigned CH = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------
  idn_op_t       op;
  logic          op_valid = 1'b0;
  logic          op_ready;
  idn_op_ev_t    op_ev;
  logic          op_ev_valid;
  phy_req_t      phy_req;
  phy_rsp_t      phy_rsp;
  buf_req_t      buf_req;
  logic          buf_req_valid;
  buf_rsp_t      buf_rsp;
  logic          buf_rsp_valid;
  idn_slot_t     nxt_slot;
  logic          nxt_valid;
  idn_slot_t     nxt_rsp;
  logic          nxt_rsp_valid;
  idn_free_req_t free_req;
  logic          free_valid;
  idn_dec_job_t  dec_job;
  logic          dec_job_valid;
  idn_ctl_t      ctl;
  logic          dq_busy;

  idn_chan #(
      .CFG      (CFG),
      .CH       (CH),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .phy_req_t(phy_req_t),
      .phy_rsp_t(phy_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .op_i           (op),
      .op_valid_i     (op_valid),
      .op_ready_o     (op_ready),
      .op_ev_o        (op_ev),
      .op_ev_valid_o  (op_ev_valid),
      .phy_req_o      (phy_req),
      .phy_rsp_i      (phy_rsp),
      .buf_req_o      (buf_req),
      .buf_req_valid_o(buf_req_valid),
      .buf_req_ready_i(rdy[0]),
      .buf_rsp_i      (buf_rsp),
      .buf_rsp_valid_i(buf_rsp_valid),
      .nxt_slot_o     (nxt_slot),
      .nxt_valid_o    (nxt_valid),
      .nxt_ready_i    (rdy[1]),
      .nxt_rsp_i      (nxt_rsp),
      .nxt_rsp_valid_i(nxt_rsp_valid),
      .free_o         (free_req),
      .free_valid_o   (free_valid),
      .free_ready_i   (rdy[2]),
      .dec_job_o      (dec_job),
      .dec_job_valid_o(dec_job_valid),
      .dec_job_ready_i(rdy[3]),
      .ctl_i          (ctl),
      .abort_valid_i  (abort_valid),
      .abort_tag_i    (abort_tag),
      .dq_busy_o      (dq_busy)
  );

  logic           abort_valid = 1'b0;
  idn_tag_t       abort_tag = '0;
  int             tmo_erase = 16000000;

  // Ready of the buffer, lookup, free and decode job ports: always, or random with +bp.
  logic     [3:0] rdy = '1;
  always @(negedge clk) begin
    if ($test$plusargs("bp")) rdy <= 4'($urandom);
  end

  // Register file reset values
  always_comb begin
    ctl = '0;
    for (int i = 0; i < IDN_OPT_NUM; i++) ctl.opt[i] = idn_opt_reset_value(idn_opt_e'(i));
    ctl.tim[IDN_TIM_CA]          = 4;
    ctl.tim[IDN_TIM_ADL]         = 60;
    ctl.tim[IDN_TIM_WHR]         = 48;
    ctl.tim[IDN_TIM_RHW]         = 40;
    ctl.tim[IDN_TIM_CCS]         = 80;
    ctl.tim[IDN_TIM_WB]          = 40;
    ctl.tim[IDN_TIM_RR]          = 8;
    ctl.tim[IDN_TIM_CS]          = 8;
    ctl.tim[IDN_TIM_CH]          = 2;
    ctl.tim[IDN_TIM_FEAT]        = 400;
    ctl.tim[IDN_TIM_POLL_R]      = 100;
    ctl.tim[IDN_TIM_POLL_P]      = 100;
    ctl.tim[IDN_TIM_POLL_E]      = 100;
    ctl.tim[IDN_TIM_POLL_I]      = 64;
    ctl.tim[IDN_TIM_RST]         = 4000;
    ctl.tmo[IDN_TMO_READ]        = 400000;
    ctl.tmo[IDN_TMO_PROG]        = 4000000;
    ctl.tmo[IDN_TMO_ERASE]       = tmo_erase;
    ctl.tmo[IDN_TMO_RESET]       = 400000;
    ctl.tmo[IDN_TMO_OTHER]       = 40000;
    ctl.page_bits                = 4'd8;
    ctl.scr_en                   = 1'b1;
    ctl.susp_en                  = 1'b1;
    ctl.opt[IDN_OPT_SUSPEND]     = '{en: 1'b1, code: 8'hA1};
    ctl.opt[IDN_OPT_RESUME]      = '{en: 1'b1, code: 8'hA2};

    // The die stub has no change write column: the program's hole goes out as FFh fill.
    ctl.opt[IDN_OPT_CHG_WCOL].en = 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Buffer, next-slot lookup (slot + 1), frees and decode jobs
  // ---------------------------------------------------------------------------------------
  logic         [7:0] slot_mem  [int][int];  // slot, byte
  int                 frees     [$];
  idn_dec_job_t       jobs      [$];
  logic         [1:0] rd_pipe_v;
  buf_word_t          rd_pipe_d [2];

  always_ff @(posedge clk) begin
    rd_pipe_v[0] <= buf_req_valid && rdy[0] && !buf_req.we;
    rd_pipe_v[1] <= rd_pipe_v[0];
    rd_pipe_d[1] <= rd_pipe_d[0];
    if (buf_req_valid && rdy[0]) begin
      if (buf_req.we) begin
        for (int k = 0; k < WB; k++) begin
          slot_mem[int'(buf_req.slot)][int'(buf_req.word)*WB+k] = buf_req.wdata[8*k+:8];
        end
      end else begin
        for (int k = 0; k < WB; k++) begin
          rd_pipe_d[0][8*k+:8] <= slot_mem[int'(buf_req.slot)][int'(buf_req.word)*WB+k];
        end
      end
    end
    nxt_rsp_valid <= nxt_valid && rdy[1];
    nxt_rsp       <= nxt_slot + 1'b1;
    if (free_valid && rdy[2] && rst_n) frees.push_back(int'(free_req.slot));
    if (dec_job_valid && rdy[3] && rst_n) jobs.push_back(dec_job);
  end
  assign buf_rsp_valid = rd_pipe_v[1];
  assign buf_rsp.rdata = rd_pipe_d[1];

  // ---------------------------------------------------------------------------------------
  // Die stubs
  // ---------------------------------------------------------------------------------------
  logic [D-1:0]             rb_n;
  logic [D-1:0][B-1:0]      ret_v;
  logic [D-1:0][B-1:0][7:0] ret_d;
  int                       resets          [D];
  int                       cache_cmds      [D];
  int                       die_err         [D];
  int                       t_busy = T_BUSY;
  logic                     stuck = 1'b0;
  int                       errors = 0;
  logic [  7:0]             id_bytes        [4] = '{8'h2C, 8'hA4, 8'h08, 8'h32};

  for (genvar d = 0; d < D; d++) begin : g_die
    tb_chan_smoke_die #(
        .B  (B),
        .D  (D),
        .DIE(d),
        .LAT(LAT)
    ) u_die (
        .clk_i       (clk),
        .ce_n_i      (rst_n ? phy_req.ce_n : '1),
        .cle_i       (phy_req.cle),
        .ale_i       (phy_req.ale),
        .we_i        (phy_req.we),
        .re_i        (phy_req.re),
        .dq_i        (phy_req.dq),
        .t_busy_i    (t_busy),
        .stuck_i     (stuck && (d == 1)),
        .rb_n_o      (rb_n[d]),
        .ret_v_o     (ret_v[d]),
        .ret_d_o     (ret_d[d]),
        .resets_o    (resets[d]),
        .cache_cmds_o(cache_cmds[d]),
        .errors_o    (die_err[d])
    );
  end

  always_comb begin
    phy_rsp      = '0;
    phy_rsp.rb_n = rb_n;
    for (int d = 0; d < D; d++) begin
      phy_rsp.dq_valid |= ret_v[d];
      phy_rsp.dq |= ret_d[d];
    end
  end

  // A returned byte outside the DQS gate would be lost.
  always_ff @(posedge clk) begin
    if (rst_n && (|phy_rsp.dq_valid) && !phy_req.dqs_gate) begin
      $display("IDN-TEST FAIL chan_smoke data returned outside the DQS gate");
      errors++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reference scrambler: bit-serial, straight from the specification.
  // ---------------------------------------------------------------------------------------
  function automatic void scr_area(ref logic [7:0] bytes[], input logic [31:0] seed);
    logic [31:0] s;
    s = seed;
    foreach (bytes[i]) begin
      for (int b = 7; b >= 0; b--) begin
        bytes[i][b] = bytes[i][b] ^ s[31];
        s = {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Event collection, DQ-busy count, watchdog
  // ---------------------------------------------------------------------------------------
  idn_op_ev_t evs          [$];
  int         cyc = 0;
  int         busy_cnt = 0;

  always_ff @(posedge clk) begin
    cyc <= cyc + 1;
    if (dq_busy) busy_cnt <= busy_cnt + 1;
    if (op_ev_valid && rst_n) begin
      evs.push_back(op_ev);
      if ($test$plusargs("debug")) begin
        $display("%0d ev %s kind %s die %0d stat %h res %h", cyc, op_ev.ev.name(),
                 op_ev.kind.name(), op_ev.ldie, op_ev.nstat, op_ev.result);
      end
    end
    if (op_valid && op_ready && $test$plusargs("debug")) begin
      $display("%0d op accepted die %0d kind %s", cyc, op.ldie, op.kind.name());
    end
    if (u_dut.u_seq.u_bus.accept && $test$plusargs("debug")) begin
      $display("%0d job %s die %0d kind %s pm %b mask %h", cyc, u_dut.u_seq.u_bus.job_i.jk.name(),
               u_dut.u_seq.u_bus.job_i.ldie, u_dut.u_seq.u_bus.job_i.cop.op.kind.name(),
               u_dut.u_seq.u_bus.job_i.cop.op.plane_mask, u_dut.u_seq.u_bus.job_i.cop.op.sect_mask);
    end
    if (dec_job_valid && rst_n && $test$plusargs("debug")) begin
      $display("%0d job slot %0d sect %0d zc %0d", cyc, dec_job.slot, dec_job.sect,
               dec_job.zero_cnt);
    end
    if (cyc > 2000000) begin
      $display("IDN-TEST FAIL chan_smoke watchdog");
      $fatal(1);
    end
  end

  function automatic idn_smask_t smask(logic [1:0][SPP-1:0] m);
    idn_smask_t r;
    r = '0;
    r[SPP-1:0] = m[0];
    r[IDN_SPP_MAX+:SPP] = m[1];
    return r;
  endfunction

  function automatic int row_of(int blk, int plane, int pg);
    return (blk << 9) | (plane << 8) | pg;
  endfunction

  // Drive between clock edges; the handshake completes at the first rising edge with ready.
  task automatic send_op(idn_op_t o);
    if ($test$plusargs("debug"))
      $display("%0d send_op die %0d kind %s", cyc, o.ldie, o.kind.name());
    @(negedge clk);
    op       = o;
    op_valid = 1'b1;
    #0.1;
    while (!op_ready) begin
      @(negedge clk);
      #0.1;
    end
    @(posedge clk);
    #0.1;
    op_valid = 1'b0;
  endtask

  task automatic wait_ev(idn_ev_e e, int die, output idn_op_ev_t got);
    int n;
    n = 0;
    forever begin
      int idx;
      idx = -1;
      foreach (evs[i]) if (idx < 0 && int'(evs[i].ldie) == die) idx = i;
      if (idx >= 0) begin
        got = evs[idx];
        evs.delete(idx);
        break;
      end
      @(posedge clk);
    end
    if (got.ev != e) begin
      $display("IDN-TEST FAIL chan_smoke die %0d expected event %s, got %s", die, e.name(),
               got.ev.name());
      errors++;
    end
  endtask

  function automatic void fill_slot(int slot);
    for (int b = 0; b < idn_slot_words(CFG) * WB; b++) begin
      slot_mem[slot][b] = (b < A) ? 8'($urandom) : 8'h00;
    end
  endfunction

  // Check the die's page against the scrambled source slots of a program.
  task automatic check_page(int die, int blk, int pg, int plane, logic [SPP-1:0] m,
                            ref int slots[$]);
    int first;
    int last;
    int r;
    logic [7:0] area[];
    first = -1;
    last  = 0;
    for (int i = 0; i < SPP; i++) begin
      if (m[i] && first < 0) first = i;
      if (m[i]) last = i;
    end
    r = row_of(blk, plane, pg);
    for (int i = first; i <= last; i++) begin
      int k;
      k = m[i] ? slots.pop_front() : -1;
      area = new[A];
      for (int b = 0; b < A; b++) area[b] = (k < 0) ? 8'hFF : slot_mem[k][b];
      if (k >= 0) begin
        scr_area(area, idn_scr_seed(
                 IDN_DIE_W'(CH * D + die),
                 IDN_BLOCK_W'(blk),
                 IDN_PAGE_W'(pg),
                 idn_sect_t'(plane * SPP + i)
                 ));
      end
      for (int b = 0; b < A; b++) begin
        if (g_check_die_byte(die, r, i * A + b) !== area[b]) begin
          $display("IDN-TEST FAIL chan_smoke die %0d page byte %0d of sector %0d", die, b, i);
          errors++;
          break;
        end
      end
    end
  endtask

  function automatic logic [7:0] g_check_die_byte(int die, int r, int c);
    logic [7:0] v;
    v = 8'hxx;
    case (die)
      0: v = g_die[0].u_die.array_mem[r][c];
      default: v = g_die[1].u_die.array_mem[r][c];
    endcase
    return v;
  endfunction

  // Check decode jobs and slot contents of a read against the program's source slots.
  task automatic check_read(int die, int blk, int pg, logic [1:0][SPP-1:0] m, int slot0,
                            ref int src[$]);
    int k;
    k = 0;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < SPP; i++) begin
        idn_dec_job_t j;
        idn_atag_t at;
        int s;
        int zc;
        if (!m[p][i]) continue;
        if (jobs.size() == 0) begin
          $display("IDN-TEST FAIL chan_smoke missing decode job");
          errors++;
          return;
        end
        j = jobs.pop_front();
        s = src.pop_front();
        at = idn_make_atag(IDN_DIE_W'(CH * D + die), IDN_BLOCK_W'(blk), IDN_PAGE_W'(pg),
                           idn_sect_t'(p * SPP + i));
        zc = 0;
        for (int b = 0; b < A; b++) begin
          zc += 8 - $countones(g_check_die_byte(die, row_of(blk, p, pg), i * A + b));
        end
        if (j.slot != idn_slot_t'(slot0 + k) || j.sect != idn_sect_t'(p * SPP + i) ||
            j.atag != at || j.t != idn_t_t'(T) || j.ch != IDN_CH_W'(CH) ||
            j.zero_cnt != IDN_ZCNT_W'(zc)) begin
          $display("IDN-TEST FAIL chan_smoke decode job %0d: %p", k, j);
          errors++;
        end
        for (int b = 0; b < ((A + WB - 1) / WB) * WB; b++) begin
          logic [7:0] exp;
          exp = (b < A) ? slot_mem[s][b] : 8'h00;
          if (slot_mem[slot0+k][b] !== exp) begin
            $display("IDN-TEST FAIL chan_smoke read slot %0d byte %0d: %h, expected %h", slot0 + k,
                     b, slot_mem[slot0+k][b], exp);
            errors++;
            break;
          end
        end
        k++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------
  string tname;
  int    seed;

  initial begin
    idn_op_t                   o;
    idn_op_ev_t                e;
    int                        src[$];
    int                        cp [$];
    logic       [1:0][SPP-1:0] m;

    if (!$value$plusargs("name=%s", tname)) tname = "chan_smoke";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rd_pipe_v = '0;
    nxt_rsp_valid = 1'b0;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // 1. Single-plane program with a hole, read back, read ID (die 0).
    m = '0;
    m[0][0] = 1'b1;
    m[0][1] = 1'b1;
    m[0][3] = 1'b1;
    src = {};
    for (int k = 0; k < 3; k++) begin
      fill_slot(10 + k);
      src.push_back(10 + k);
    end
    o            = '0;
    o.kind       = IDN_NOP_PROGRAM;
    o.plane_mask = 2'b01;
    o.block      = 16'd5;
    o.page       = 16'd3;
    o.sect_mask  = smask(m);
    o.t          = idn_t_t'(T);
    o.tag        = '{8'd7, 8'd7};
    o.head_slot  = 10'd10;
    send_op(o);
    wait_ev(IDN_EV_DATA_DONE, 0, e);
    wait_ev(IDN_EV_OP_DONE, 0, e);
    if (e.fail_planes != 0 || !e.nstat[IDN_NST_RDY]) begin
      $display("IDN-TEST FAIL chan_smoke program status %h", e.nstat);
      errors++;
    end
    repeat (10) @(posedge clk);
    if (frees.size() != 3) begin
      $display("IDN-TEST FAIL chan_smoke %0d frees, expected 3", frees.size());
      errors++;
    end
    frees = {};
    cp = src;
    check_page(0, 5, 3, 0, m[0], cp);
    o.kind      = IDN_NOP_READ;
    o.head_slot = 10'd20;
    send_op(o);
    wait_ev(IDN_EV_DATA_DONE, 0, e);
    wait_ev(IDN_EV_OP_DONE, 0, e);
    repeat (50) @(posedge clk);
    cp = src;
    check_read(0, 5, 3, m, 20, cp);
    o      = '0;
    o.kind = IDN_NOP_READ_ID;
    o.tag  = '{8'd9, 8'd9};
    send_op(o);
    wait_ev(IDN_EV_OP_DONE, 0, e);
    if (e.result != {id_bytes[3], id_bytes[2], id_bytes[1], id_bytes[0]}) begin
      $display("IDN-TEST FAIL chan_smoke read ID %h", e.result);
      errors++;
    end
    $display("chan_smoke: single-plane program, read, read ID done at cycle %0d", cyc);

    // 2. Two-plane program of whole pages on die 1, two-plane read of two runs per plane.
    m   = '1;
    src = {};
    // Merged from two commands (tags 3 and 4): plane 1's chain starts at slot 600.
    for (int k = 0; k < 2 * SPP; k++) begin
      fill_slot((k < SPP) ? 40 + k : 600 + k - SPP);
      src.push_back((k < SPP) ? 40 + k : 600 + k - SPP);
    end
    o              = '0;
    o.kind         = IDN_NOP_PROGRAM;
    o.ldie         = 3'd1;
    o.plane_mask   = 2'b11;
    o.block        = 16'd9;
    o.page         = 16'd1;
    o.sect_mask    = smask(m);
    o.t            = idn_t_t'(T);
    o.tag          = '{8'd3, 8'd4};
    o.head_slot    = 10'd40;
    o.head_slot_p1 = 10'd600;
    send_op(o);
    wait_ev(IDN_EV_DATA_DONE, 1, e);
    wait_ev(IDN_EV_OP_DONE, 1, e);
    repeat (10) @(posedge clk);
    if (frees != src) begin
      $display("IDN-TEST FAIL chan_smoke frees %p, expected %p", frees, src);
      errors++;
    end
    frees = {};
    cp = src;
    check_page(1, 9, 1, 0, m[0], cp);
    check_page(1, 9, 1, 1, m[1], cp);
    m           = '0;
    m[0][0]     = 1'b1;
    m[0][2]     = 1'b1;
    m[0][3]     = 1'b1;
    m[1][1]     = 1'b1;
    m[1][SPP-1] = 1'b1;
    src         = {40, 42, 43, 600 + 1, 600 + SPP - 1};
    o.kind      = IDN_NOP_READ;
    o.sect_mask = smask(m);
    o.head_slot = 10'd100;
    send_op(o);
    wait_ev(IDN_EV_DATA_DONE, 1, e);
    wait_ev(IDN_EV_OP_DONE, 1, e);
    repeat (50) @(posedge clk);
    check_read(1, 9, 1, m, 100, src);
    $display("chan_smoke: two-plane program and read done at cycle %0d", cyc);

    // 2b. Random cache reads on die 1: pages 1 (programmed above), 2 and 4 of block 9.
    begin
      int s2[$];
      int s4[$];
      int c0;
      logic [1:0][SPP-1:0] mc[3];
      for (int pg = 2; pg <= 4; pg += 2) begin
        m = '0;
        m[0] = '1;
        for (int k = 0; k < SPP; k++) begin
          fill_slot(400 + pg * SPP + k);
          if (pg == 2) s2.push_back(400 + pg * SPP + k);
          else s4.push_back(400 + pg * SPP + k);
        end
        o            = '0;
        o.kind       = IDN_NOP_PROGRAM;
        o.ldie       = 3'd1;
        o.plane_mask = 2'b01;
        o.block      = 16'd9;
        o.page       = 16'(pg);
        o.sect_mask  = smask(m);
        o.t          = idn_t_t'(T);
        o.tag        = '{8'd5, 8'd5};
        o.head_slot  = 10'(400 + pg * SPP);
        send_op(o);
        wait_ev(IDN_EV_DATA_DONE, 1, e);
        wait_ev(IDN_EV_OP_DONE, 1, e);
      end
      frees = {};
      jobs  = {};
      c0    = cache_cmds[1];
      for (int r = 0; r < 3; r++) begin
        mc[r] = '0;
        for (int i = 0; i < 3; i++) mc[r][0][(r+i)%SPP] = 1'b1;
        o            = '0;
        o.kind       = IDN_NOP_READ;
        o.cache      = (r < 2);
        o.ldie       = 3'd1;
        o.plane_mask = 2'b01;
        o.block      = 16'd9;
        o.page       = 16'((r == 0) ? 1 : 2 * r);
        o.sect_mask  = smask(mc[r]);
        o.t          = idn_t_t'(T);
        o.tag        = '{8'(20 + r), 8'(20 + r)};
        o.head_slot  = 10'(150 + 4 * r);
        send_op(o);
      end
      for (int r = 0; r < 3; r++) begin
        wait_ev(IDN_EV_DATA_DONE, 1, e);
        wait_ev(IDN_EV_OP_DONE, 1, e);
      end
      repeat (50) @(posedge clk);
      for (int r = 0; r < 3; r++) begin
        int sr[$];
        for (int i = 0; i < SPP; i++) begin
          if (mc[r][0][i]) sr.push_back((r == 0) ? 40 + i : ((r == 1) ? s2[i] : s4[i]));
        end
        check_read(1, 9, (r == 0) ? 1 : 2 * r, mc[r], 150 + 4 * r, sr);
      end
      if (cache_cmds[1] - c0 != 3) begin
        $display("IDN-TEST FAIL chan_smoke %0d cache read commands, expected 3",
                 cache_cmds[1] - c0);
        errors++;
      end
      $display("chan_smoke: random cache reads done at cycle %0d", cyc);
    end

    // 3. Two-plane erase on die 0.
    o            = '0;
    o.kind       = IDN_NOP_ERASE;
    o.plane_mask = 2'b11;
    o.block      = 16'd5;
    send_op(o);
    wait_ev(IDN_EV_DATA_DONE, 0, e);  // an erase's confirm (D0h) issued
    wait_ev(IDN_EV_OP_DONE, 0, e);
    if (e.fail_planes != 0) begin
      $display("IDN-TEST FAIL chan_smoke erase fail planes %b", e.fail_planes);
      errors++;
    end

    // 3b. Suspend an erase on die 0, read on the die, resume, erase completes.
    begin
      t_busy       = 3000;
      o            = '0;
      o.kind       = IDN_NOP_ERASE;
      o.plane_mask = 2'b01;
      o.block      = 16'd11;
      o.tag        = '{8'd50, 8'd50};
      send_op(o);
      wait_ev(IDN_EV_DATA_DONE, 0, e);
      repeat (500) @(posedge clk);
      o.kind = IDN_NOP_SUSPEND;
      send_op(o);
      wait_ev(IDN_EV_SUSPENDED, 0, e);
      t_busy       = T_BUSY;
      o            = '0;
      o.kind       = IDN_NOP_READ;
      o.plane_mask = 2'b01;
      o.block      = 16'd9;
      o.sect_mask  = 32'h1;
      o.t          = idn_t_t'(T);
      o.tag        = '{8'd51, 8'd51};
      o.head_slot  = 10'd700;
      send_op(o);
      wait_ev(IDN_EV_DATA_DONE, 0, e);
      wait_ev(IDN_EV_OP_DONE, 0, e);
      o            = '0;
      o.kind       = IDN_NOP_RESUME;
      o.plane_mask = 2'b01;
      o.tag        = '{8'd50, 8'd50};
      send_op(o);
      wait_ev(IDN_EV_RESUMED, 0, e);
      wait_ev(IDN_EV_OP_DONE, 0, e);
      if (e.kind != IDN_NOP_ERASE || e.tag[0] != 8'd50) begin
        $display("IDN-TEST FAIL chan_smoke resumed erase ended with %s", e.kind.name());
        errors++;
      end
      // A suspend with nothing to suspend is dropped without an event.
      o.kind = IDN_NOP_SUSPEND;
      send_op(o);
      repeat (200) @(posedge clk);
      if (evs.size() != 0) begin
        $display("IDN-TEST FAIL chan_smoke event for a void suspend");
        errors++;
      end
      jobs = {};
      $display("chan_smoke: suspend, read, resume done at cycle %0d", cyc);
    end

    // 4. DQ busy: one 4 KiB read outstanding per die, tR 4000 cycles, 20000 cycles.
    begin
      int spr;
      int b0;
      int c0;
      int nread;
      int busy_pct;
      int p0;
      spr    = (4096 / CFG.SECTOR_BYTES > SPP) ? SPP : 4096 / CFG.SECTOR_BYTES;
      t_busy = 4000;
      jobs   = {};
      nread  = 0;
      for (int d = 0; d < D; d++) begin
        o            = '0;
        o.kind       = IDN_NOP_READ;
        o.ldie       = 3'(d);
        o.plane_mask = 2'b01;
        o.block      = 16'(d);
        o.page       = 16'd0;
        o.sect_mask  = 32'(((1 << spr) - 1) << ((d * spr) % SPP));
        o.t          = idn_t_t'(T_DQ);
        o.tag        = '{8'(d), 8'(d)};
        o.head_slot  = 10'(200 + 8 * d);
        send_op(o);
      end
      c0 = -1;
      b0 = 0;
      p0 = cyc;
      while (c0 < 0 || cyc < c0 + 20000) begin
        @(posedge clk);
        if (c0 < 0 && cyc > p0 + 6000) begin
          c0 = cyc;
          b0 = busy_cnt;
        end
        foreach (evs[i]) begin
          if (evs[i].ev == IDN_EV_DATA_DONE) begin
            int d;
            int pl;
            int first;
            d = int'(evs[i].ldie);
            evs.delete(i);
            nread++;
            o            = '0;
            o.kind       = IDN_NOP_READ;
            o.ldie       = 3'(d);
            pl           = int'($urandom % 2);
            first        = pl * IDN_SPP_MAX + spr * int'($urandom % (SPP / spr));
            o.plane_mask = 2'(1 << pl);
            o.block      = 16'($urandom % 64);
            o.page       = 16'($urandom % 64);
            o.sect_mask  = '0;
            for (int i = 0; i < spr; i++) o.sect_mask[first+i] = 1'b1;
            o.t         = idn_t_t'(T_DQ);
            o.tag       = '{8'(d), 8'(d)};
            o.head_slot = 10'(200 + 8 * d);
            send_op(o);
            break;
          end
        end
        jobs = {};
      end
      busy_pct = (100 * (busy_cnt - b0)) / 20000;
      $display("chan_smoke: DQ busy %0d%% over 20000 cycles (%0d reads)", busy_pct, nread);
      if ((busy_pct < 80) && (CFG.NUM_CH == 8)) begin
        $display("IDN-TEST FAIL chan_smoke DQ busy %0d%% below 80%%", busy_pct);
        errors++;
      end
      // Drain
      repeat (12000) @(posedge clk);
      evs = {};
      jobs = {};
      t_busy = T_BUSY;
    end

    // 5. Abort mid data-out: a 4-sector read cut after its first sector. Every sector still
    //    gets one decode job: the first decoded, the cut and discarded ones dropped.
    begin
      int njobs;
      int ndrop;
      m = '0;
      for (int i = 0; i < 4; i++) m[0][i] = 1'b1;
      o            = '0;
      o.kind       = IDN_NOP_READ;
      o.ldie       = 3'd0;
      o.plane_mask = 2'b01;
      o.block      = 16'd7;
      o.sect_mask  = smask(m);
      o.t          = idn_t_t'(T);
      o.tag        = '{8'd33, 8'd33};
      o.head_slot  = 10'd300;
      send_op(o);
      while (jobs.size() == 0) @(posedge clk);
      repeat (40) @(posedge clk);
      abort_valid <= 1'b1;
      abort_tag   <= 8'd33;
      @(posedge clk);
      abort_valid <= 1'b0;
      wait_ev(IDN_EV_DATA_DONE, 0, e);
      wait_ev(IDN_EV_OP_DONE, 0, e);
      repeat (100) @(posedge clk);
      njobs = jobs.size();
      ndrop = 0;
      foreach (jobs[i]) if (jobs[i].drop) ndrop++;
      if ((njobs != 4) || (ndrop != 3) || jobs[0].drop) begin
        $display("IDN-TEST FAIL chan_smoke abort: %0d decode jobs (%0d dropped), %s", njobs, ndrop,
                 "expected 4 with the last 3 dropped");
        errors++;
      end
      jobs = {};
      $display("chan_smoke: abort cut the read after %0d sector(s)", njobs - ndrop);
    end

    // 6. Timeout: die 1 stays busy after an erase; the channel resets every die.
    begin
      int r0[D];
      for (int d = 0; d < D; d++) r0[d] = resets[d];
      tmo_erase    = 3000;
      stuck        = 1'b1;
      o            = '0;
      o.kind       = IDN_NOP_ERASE;
      o.ldie       = 3'd1;
      o.plane_mask = 2'b01;
      o.block      = 16'd2;
      o.tag        = '{8'd44, 8'd44};
      send_op(o);
      wait_ev(IDN_EV_DATA_DONE, 1, e);
      wait_ev(IDN_EV_TIMEOUT, 1, e);
      stuck = 1'b0;
      wait_ev(IDN_EV_RESET_DONE, 1, e);
      tmo_erase = 16000000;
      for (int d = 0; d < D; d++) begin
        if (resets[d] != r0[d] + 1) begin
          $display("IDN-TEST FAIL chan_smoke die %0d saw %0d resets", d, resets[d] - r0[d]);
          errors++;
        end
      end
      $display("chan_smoke: timeout and channel reset done at cycle %0d", cyc);
    end

    for (int d = 0; d < D; d++) errors += die_err[d];
    if (errors == 0) begin
      $display("IDN-TEST PASS %s", tname);
      $finish;
    end else begin
      $display("IDN-TEST FAIL %s %0d errors", tname, errors);
      $fatal(1);
    end
  end

endmodule
