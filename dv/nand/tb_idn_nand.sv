// tb_idn_nand: self-test of the NAND PHY and die models, driven by a directed controller
// driver (idn_nand_bfm) with the opcode table's reset values. Checks read ID, set and get
// features, page program and read, change read column, bit errors cleared by the read
// level, erase, program and erase status failures per plane, two-plane program and read
// with the enhanced change column, cache read, change write column inside a program, the
// status of a cache program chain with a failure in its middle (FAILC the previous page once
// RDY, FAIL valid with ARDY), suspend and resume of a program, and that
// each timing checker fires when its gap is cut short (T_WHR, T_CA) and that bytes returned
// with dqs_gate low are reported. Plusargs: +name=<test> +seed=<n>.
`include "idn_typedefs.svh"

module tb_idn_nand;
  import idn_pkg::*;
  import idn_nand_pkg::*;

  `include "idn_nand_bfm.svh"

  localparam int unsigned WATCHDOG = 400000;

  logic clk;
  logic rst_n;
  string tname;
  int unsigned seed;
  int unsigned n_fail;

  initial begin
    clk = 0;
    forever #(CLK_HALF_PERIOD) clk = ~clk;
  end

  idn_phy_if phy_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  idn_nand_phy phy;
  idn_nand_bfm bfm;
  idn_ctl_t ctl;

  function automatic void fail(string msg);
    n_fail++;
    $display("IDN-TEST check failed: %s", msg);
  endfunction

  function automatic int unsigned row(int unsigned blk, int unsigned pl, int unsigned pg);
    return (blk << (ctl.page_bits + 1)) | (pl << ctl.page_bits) | pg;
  endfunction

  task automatic page_read(int unsigned d, int unsigned r, int unsigned c, int unsigned n,
                           output byte unsigned data[]);
    bfm.sel(d);
    bfm.cmd(bfm.op(IDN_OPT_READ_1));
    bfm.addr5(c, r);
    bfm.cmd(bfm.op(IDN_OPT_READ_2));
    bfm.wait_ready(d);
    bfm.dout(n, 0, data);
    bfm.desel();
  endtask

  task automatic page_prog(int unsigned d, int unsigned r, int unsigned c, byte unsigned data[],
                           bit wait_done = 1);
    bfm.sel(d);
    bfm.cmd(bfm.op(IDN_OPT_PROG_1));
    bfm.addr5(c, r);
    bfm.din(data);
    bfm.cmd(bfm.op(IDN_OPT_PROG_2));
    if (wait_done) bfm.wait_ready(d);
    bfm.desel();
  endtask

  task automatic rand_bytes(int unsigned n, output byte unsigned d[]);
    d = new[n];
    foreach (d[i]) d[i] = 8'($urandom);
  endtask

  function automatic void cmp(string what, byte unsigned got[], byte unsigned exp[]);
    int unsigned bad = 0;
    if (got.size() != exp.size()) begin
      fail($sformatf("%s: %0d bytes, %0d expected", what, got.size(), exp.size()));
      return;
    end
    foreach (got[i]) if (got[i] != exp[i]) bad++;
    if (bad != 0) fail($sformatf("%s: %0d bytes differ", what, bad));
  endfunction

  // One sequence that uses every timing of the PHY interface once: a page read with a
  // status poll, the return to data output, a change read column, a program, a deselect.
  task automatic timing_seq(int unsigned blk);
    byte unsigned r[], w[];
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_1));
    bfm.addr5(0, row(blk, 0, 0));
    bfm.cmd(bfm.op(IDN_OPT_READ_2));
    bfm.idle(bfm.tim(IDN_TIM_WB) + 4);
    bfm.cmd(bfm.op(IDN_OPT_READ_STATUS));
    bfm.dout(1, bfm.tim(IDN_TIM_WHR), r);
    bfm.wait_ready(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_1));
    bfm.dout(4, bfm.tim(IDN_TIM_WHR), r);
    bfm.cmd(bfm.op(IDN_OPT_CHG_COL_1));
    bfm.ca(1'b0, 8'd16);
    bfm.ca(1'b0, 8'd0);
    bfm.cmd(bfm.op(IDN_OPT_CHG_COL_2));
    bfm.dout(4, bfm.tim(IDN_TIM_CCS), r);
    rand_bytes(8, w);
    bfm.cmd(bfm.op(IDN_OPT_PROG_1));
    bfm.addr5(0, row(blk, 0, 1));
    bfm.din(w);
    bfm.cmd(bfm.op(IDN_OPT_PROG_2));
    bfm.wait_ready(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_STATUS));
    bfm.dout(1, bfm.tim(IDN_TIM_WHR), r);
    bfm.desel();
  endtask

  // Each timing checker fires when the programmed value exceeds the gap the driver leaves.
  task automatic timing_checks();
    idn_tim_e tl[10] = '{
        IDN_TIM_CS,
        IDN_TIM_CH,
        IDN_TIM_CA,
        IDN_TIM_ADL,
        IDN_TIM_WHR,
        IDN_TIM_RHW,
        IDN_TIM_CCS,
        IDN_TIM_RR,
        IDN_TIM_WB,
        IDN_TIM_POLL_R
    };
    idn_ctl_t c;
    int unsigned e0;
    e0 = idn_nand_log::count();
    timing_seq(40);
    if (idn_nand_log::count() != e0) fail("timing sequence reports errors at the driver's timings");
    foreach (tl[i]) begin
      e0 = idn_nand_log::count();
      c = ctl;
      c.tim[tl[i]] = ctl.tim[tl[i]] + 300;
      phy.set_ctl(c);
      timing_seq(41 + i);
      // A late R/B# edge may have hidden a busy time: let the die finish before going on.
      while (!phy.die[0].ready()) bfm.idle(1);
      bfm.idle(8);
      phy.set_ctl(ctl);
      if (idn_nand_log::count() == e0) fail($sformatf("%s violation not reported", tl[i].name()));
      idn_nand_log::n_err = e0;
    end
  endtask

  task automatic run_checks();
    byte unsigned w[], r[], e[], wa[], wb[];
    logic [7:0] s;
    int unsigned e0;
    int unsigned pb = ctl.page_bits;
    // Scrambler: the first 32 output bits are the seed, bit 31 first; bit 32 is the XOR of
    // seed bits 31, 21, 1 and 0.
    begin
      logic [31:0] sd;
      logic fb;
      sd = idn_scr_seed(5'd3, 16'd77, 16'd9, 5'd17);
      w  = new[5];
      foreach (w[i]) w[i] = 8'h00;
      idn_scrambler::apply(w, 5, sd);
      fb = sd[31] ^ sd[21] ^ sd[1] ^ sd[0];
      if ({w[0], w[1], w[2], w[3]} != sd || w[4][7] != fb) fail("scrambler sequence");
      idn_scrambler::apply(w, 5, sd);
      foreach (w[i]) if (w[i] != 0) fail("scrambler is not an involution");
    end
    // Reset every die.
    for (int d = 0; d < ND; d++) begin
      bfm.sel(d);
      bfm.cmd(bfm.op(IDN_OPT_RESET));
      bfm.wait_ready(d);
      bfm.desel();
    end
    // Read ID.
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_ID));
    bfm.ca(1'b0, 8'h00);
    bfm.dout(4, bfm.tim(IDN_TIM_WHR), r);
    bfm.desel();
    if ({r[3], r[2], r[1], r[0]} != phy.die[0].id_word(0)) fail("read ID bytes");
    // Set and get features.
    bfm.sel(1 % ND);
    bfm.cmd(bfm.op(IDN_OPT_SET_FEAT));
    bfm.ca(1'b0, 8'h89);
    w = '{8'h11, 8'h22, 8'h33, 8'h44};
    bfm.din(w);
    bfm.wait_ready(1 % ND);
    bfm.cmd(bfm.op(IDN_OPT_GET_FEAT));
    bfm.ca(1'b0, 8'h89);
    bfm.wait_ready(1 % ND);
    bfm.dout(4, bfm.tim(IDN_TIM_WHR), r);
    bfm.desel();
    cmp("get features", r, w);
    if (phy.die[1%ND].feature(8'h89) != 32'h44332211) fail("feature storage");
    // Program and read a page; change read column.
    rand_bytes(300, w);
    page_prog(0, row(3, 0, 5), 100, w);
    bfm.status(0, s);
    if (s != 8'hE0) fail($sformatf("status after program %02X", s));
    page_read(0, row(3, 0, 5), 100, 300, r);
    cmp("page read", r, w);
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_CHG_COL_1));
    bfm.ca(1'b0, 8'(150));
    bfm.ca(1'b0, 8'(150 >> 8));
    bfm.cmd(bfm.op(IDN_OPT_CHG_COL_2));
    bfm.dout(10, bfm.tim(IDN_TIM_CCS), r);
    bfm.desel();
    e = new[10];
    foreach (e[i]) e[i] = w[50+i];
    cmp("change read column", r, e);
    // Bit error cleared at read level 5 of the retry feature address.
    phy.die[0].inject_flip(3, 0, 5, 110, 3, 1'b1, 32'h5);
    page_read(0, row(3, 0, 5), 100, 20, r);
    if (r[10] != (w[10] ^ 8'h08)) fail("injected bit error not applied");
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_SET_FEAT));
    bfm.ca(1'b0, 8'h7A);
    e = '{8'h05, 8'h00, 8'h00, 8'h00};
    bfm.din(e);
    bfm.wait_ready(0);
    bfm.desel();
    page_read(0, row(3, 0, 5), 100, 20, r);
    if (r[10] != w[10]) fail("bit error not cleared at its read level");
    // Erase; the page reads as FFh.
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_ERASE_1));
    bfm.addr3(row(3, 0, 0));
    bfm.cmd(bfm.op(IDN_OPT_ERASE_2));
    bfm.wait_ready(0);
    bfm.desel();
    page_read(0, row(3, 0, 5), 100, 8, r);
    foreach (r[i]) if (r[i] != 8'hFF) fail("erased page not FFh");
    // Program fail on plane 1 of a two-plane program; enhanced status per plane.
    phy.die[0].fail_prog[1] = 1;
    rand_bytes(64, w);
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_PROG_1));
    bfm.addr5(0, row(7, 0, 2));
    bfm.din(w);
    bfm.cmd(bfm.op(IDN_OPT_PROG_2PLANE));
    bfm.idle(bfm.tim(IDN_TIM_WB));
    bfm.cmd(bfm.op(IDN_OPT_PROG_1));
    bfm.addr5(0, row(7, 1, 2));
    bfm.din(w);
    bfm.cmd(bfm.op(IDN_OPT_PROG_2));
    bfm.wait_ready(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_STAT_EN));
    bfm.addr3(row(7, 1, 2));
    bfm.dout(1, bfm.tim(IDN_TIM_WHR), r);
    if (r[0] != 8'hE1) fail($sformatf("enhanced status plane 1 %02X", r[0]));
    bfm.cmd(bfm.op(IDN_OPT_READ_STAT_EN));
    bfm.addr3(row(7, 0, 2));
    bfm.dout(1, bfm.tim(IDN_TIM_WHR), r);
    if (r[0] != 8'hE0) fail($sformatf("enhanced status plane 0 %02X", r[0]));
    bfm.desel();
    // Two-plane read of plane 0 data through the enhanced change column.
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_1));
    bfm.addr5(0, row(7, 0, 2));
    bfm.cmd(bfm.op(IDN_OPT_READ_2PLANE));
    bfm.idle(bfm.tim(IDN_TIM_WB));
    bfm.cmd(bfm.op(IDN_OPT_READ_1));
    bfm.addr5(0, row(7, 1, 2));
    bfm.cmd(bfm.op(IDN_OPT_READ_2));
    bfm.wait_ready(0);
    bfm.cmd(bfm.op(IDN_OPT_CHG_COL_EN));
    bfm.addr5(0, row(7, 0, 2));
    bfm.cmd(bfm.op(IDN_OPT_CHG_COL_2));
    bfm.dout(64, bfm.tim(IDN_TIM_CCS), r);
    bfm.desel();
    cmp("two-plane read plane 0", r, w);
    if (!phy.die[0].page_erased(7, 1, 2)) fail("failed program stored data");
    // Erase fail on plane 0.
    phy.die[0].fail_erase[0] = 1;
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_ERASE_1));
    bfm.addr3(row(7, 0, 0));
    bfm.cmd(bfm.op(IDN_OPT_ERASE_2));
    bfm.wait_ready(0);
    bfm.desel();
    bfm.status(0, s);
    if (s != 8'hE1) fail($sformatf("status after erase fail %02X", s));
    if (phy.die[0].page_erased(7, 0, 2)) fail("failed erase erased the block");
    // Cache read: page 0 then page 1 of block 9 (random cache read), then end.
    rand_bytes(40, w);
    page_prog(0, row(9, 0, 0), 0, w);
    rand_bytes(40, e);
    page_prog(0, row(9, 0, 1), 0, e);
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_1));
    bfm.addr5(0, row(9, 0, 0));
    bfm.cmd(bfm.op(IDN_OPT_READ_2));
    bfm.wait_ready(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_1));
    bfm.addr5(0, row(9, 0, 1));
    bfm.cmd(bfm.op(IDN_OPT_CACHE_SEQ));
    bfm.wait_ready(0);
    bfm.dout(40, 0, r);
    cmp("cache read first page", r, w);
    if (phy.die[0].array_ready()) fail("array ready during a cache read");
    bfm.cmd(bfm.op(IDN_OPT_CACHE_END));
    bfm.wait_ready(0);
    bfm.dout(40, 0, r);
    bfm.desel();
    cmp("cache read last page", r, e);
    // Change write column: 16 bytes at column 0, 16 at column 200, the bytes between erased.
    rand_bytes(16, wa);
    rand_bytes(16, wb);
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_PROG_1));
    bfm.addr5(0, row(12, 0, 3));
    bfm.din(wa);
    bfm.cmd(bfm.op(IDN_OPT_CHG_WCOL));
    bfm.ca(1'b0, 8'(200));
    bfm.ca(1'b0, 8'(200 >> 8));
    bfm.idle(bfm.tim(IDN_TIM_CCS));
    bfm.din(wb);
    bfm.cmd(bfm.op(IDN_OPT_PROG_2));
    bfm.wait_ready(0);
    bfm.desel();
    page_read(0, row(12, 0, 3), 0, 216, r);
    for (int i = 0; i < 216; i++) begin
      byte unsigned x = (i < 16) ? wa[i] : ((i >= 200) ? wb[i-200] : 8'hFF);
      if (r[i] != x) begin
        fail($sformatf("change write column: byte %0d %02X, %02X expected", i, r[i], x));
        break;
      end
    end
    // Cache program chain of four pages, page 1 failing: status after each confirm once RDY.
    phy.die[0].fail_prog_at[idn_nand_die::key(13, 0, 1)] = 1'b1;
    for (int n = 0; n < 4; n++) begin
      logic [7:0] exp_s[4] = '{8'hC1, 8'hC1, 8'hC3, 8'hE0};
      rand_bytes(24, wa);
      bfm.sel(0);
      bfm.cmd(bfm.op(IDN_OPT_PROG_1));
      bfm.addr5(0, row(13, 0, n));
      bfm.din(wa);
      bfm.cmd(bfm.op(n == 3 ? IDN_OPT_PROG_2 : IDN_OPT_CACHE_PROG));
      bfm.wait_ready(0);
      bfm.desel();
      bfm.status(0, s);
      if (s != exp_s[n])
        fail($sformatf("cache program page %0d: status %02X, %02X expected", n, s, exp_s[n]));
    end
    if (!phy.die[0].page_erased(13, 0, 1)) fail("failed cache program stored data");
    if (phy.die[0].page_erased(13, 0, 2)) fail("cache program after the failed one not stored");
    // Suspend and resume of a program (opcodes set by the test).
    phy.die[0].t_prog = 3000;
    rand_bytes(32, w);
    page_prog(0, row(11, 0, 0), 0, w, 1'b0);
    bfm.idle(200);
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_SUSPEND));
    bfm.wait_ready(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_STATUS));
    bfm.dout(1, bfm.tim(IDN_TIM_WHR), r);
    if (r[0] != 8'hE8) fail($sformatf("status while suspended %02X", r[0]));
    bfm.desel();
    page_read(0, row(9, 0, 1), 0, 40, r);
    cmp("read during suspend", r, e);
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_RESUME));
    bfm.idle(bfm.tim(IDN_TIM_WB) + 4);
    if (!phy.die[0].ready()) begin
      bfm.wait_ready(0);
    end else fail("die ready right after resume");
    bfm.desel();
    page_read(0, row(11, 0, 0), 0, 32, r);
    cmp("program after resume", r, w);
    if (phy.die[0].n_susp != 1 || phy.die[0].n_resume != 1) fail("suspend/resume counts");
    timing_checks();
    // The checkers fire: T_WHR cut short, T_CA cut short, bytes outside the gate.
    if (idn_nand_log::count() != 0) fail("model errors before the negative checks");
    e0 = idn_nand_log::count();
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_STATUS));
    bfm.cut_whr = 10;
    bfm.dout(1, bfm.tim(IDN_TIM_WHR), r);
    bfm.desel();
    if (idn_nand_log::count() != e0 + 1) fail("T_WHR violation not reported");
    e0 = idn_nand_log::count();
    bfm.sel(0);
    @(posedge clk);
    phy_if.req.cle = 1;
    phy_if.req.we = NB'(1);
    phy_if.req.dq[0] = bfm.op(IDN_OPT_READ_ID);
    phy_if.req.dq_oe = 1;
    @(posedge clk);
    phy_if.req.cle   = 0;
    phy_if.req.ale   = 1;
    phy_if.req.dq[0] = 0;
    bfm.idle(bfm.tim(IDN_TIM_WHR));
    bfm.desel();
    if (idn_nand_log::count() != e0 + 1) fail("T_CA violation not reported");
    e0 = idn_nand_log::count();
    bfm.sel(0);
    bfm.cmd(bfm.op(IDN_OPT_READ_STATUS));
    bfm.idle(bfm.tim(IDN_TIM_WHR));
    @(posedge clk);
    phy_if.req.re = NB'(1);
    phy_if.req.dqs_gate = 1;
    @(posedge clk);
    phy_if.req.re = '0;
    bfm.idle(phy.lat + 2);
    bfm.desel();
    if (idn_nand_log::count() != e0 + 1) fail("byte returned outside dqs_gate not reported");
    idn_nand_log::n_err = 0;
  endtask

  initial begin
    if (!$value$plusargs("name=%s", tname)) tname = "nand_model";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    n_fail = 0;
    rst_n  = 0;
    for (int i = 0; i < IDN_OPT_NUM; i++) ctl.opt[i] = idn_opt_reset_value(idn_opt_e'(i));
    ctl.opt[IDN_OPT_SUSPEND] = '{en: 1'b1, code: 8'h61};
    ctl.opt[IDN_OPT_RESUME] = '{en: 1'b1, code: 8'hD2};
    ctl.opt[IDN_OPT_RETRY_FADDR] = '{en: 1'b1, code: 8'h7A};
    ctl.tim = '0;
    ctl.tim[IDN_TIM_CA] = 4;
    ctl.tim[IDN_TIM_ADL] = 60;
    ctl.tim[IDN_TIM_WHR] = 48;
    ctl.tim[IDN_TIM_RHW] = 40;
    ctl.tim[IDN_TIM_CCS] = 80;
    ctl.tim[IDN_TIM_WB] = 40;
    ctl.tim[IDN_TIM_RR] = 8;
    ctl.tim[IDN_TIM_CS] = 8;
    ctl.tim[IDN_TIM_CH] = 2;
    ctl.page_bits = 8;
    phy = new("phy0", phy_if, PAGE_SIZE, 0);
    phy.lat = $urandom_range(IDN_PHY_LAT_MAX, 2);
    phy.set_ctl(ctl);
    foreach (phy.die[d]) begin
      phy.die[d].t_r = 500;
      phy.die[d].t_prog = 900;
      phy.die[d].t_bers = 1200;
      phy.die[d].t_rst = 300;
      phy.die[d].t_feat = 100;
      phy.die[d].t_dbsy = 10;
    end
    bfm = new(phy_if, ctl, phy.lat);
    bfm.init();
    phy.run();
    repeat (3) @(posedge clk);
    rst_n = 1;
    fork
      begin
        run_checks();
      end
      begin
        repeat (WATCHDOG) @(posedge clk);
        fail("cycle watchdog");
      end
    join_any
    if (idn_nand_log::count() != 0) fail($sformatf("%0d model errors", idn_nand_log::count()));
    if (n_fail == 0) $display("IDN-TEST PASS %s", tname);
    else begin
      $display("IDN-TEST FAIL %s %0d checks failed", tname, n_fail);
      $fatal(1, "test failed");
    end
    $finish;
  end
endmodule
