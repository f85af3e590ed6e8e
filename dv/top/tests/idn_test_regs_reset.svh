// idn_test_regs_reset: every register of the register chapter read after the reset, before
// the firmware writes anything, against the chapter's reset values written out here (not
// taken from the register layer or the design's package): identity and configuration,
// control, status, interrupt, error log, abort, the command and DQ-busy counters, all four
// submission and completion rings, the whole ONFI opcode table (entries 20 to 22, suspend,
// resume and the read-retry feature address, zero with the enable clear), every NAND timing,
// every timeout, the read-retry table and its default, the bandwidth regulator registers
// (zero: disabled). No read may answer PSLVERR. SUSP_CTRL
// is 040003E8h (1000 cycles in [23:0], 4 suspends in [27:24]) and STATUS 00000001h ([0] is
// set while no command is in the block, as after a reset; the stopped
// fields are clear). DQ_BUSY is read for the configuration's channels. Then one read status
// command runs, to show the block works after the reads.
class idn_test_regs_reset extends idn_test_base;
  // Opcode table of the register chapter: code, and whether the entry resets enabled.
  localparam logic [7:0] OPC_RESET[24] = '{
      8'hFF,
      8'h90,
      8'h70,
      8'h78,
      8'h00,
      8'h30,
      8'h31,
      8'h3F,
      8'h32,
      8'h05,
      8'hE0,
      8'h06,
      8'h80,
      8'h10,
      8'h11,
      8'h15,
      8'h60,
      8'hD0,
      8'hEF,
      8'hEE,
      8'h00,
      8'h00,
      8'h00,
      8'h85
  };
  localparam logic [23:0] OPC_EN_RESET = 24'hFFFF_FF & ~(24'h7 << 20);
  // NAND timings T_CA .. T_RST and the timeouts: read, program, erase, reset, other.
  localparam int unsigned TIM_RST[15] = '{
      4,
      60,
      48,
      40,
      80,
      40,
      8,
      8,
      2,
      400,
      3000,
      8000,
      8000,
      64,
      4000
  };
  localparam int unsigned TMO_RST[5] = '{400_000, 4_000_000, 16_000_000, 400_000, 40_000};
  int unsigned n_read;

  function new(idn_env env);
    super.new(env);
  endfunction

  task chk(logic [15:0] a, logic [31:0] exp, string what);
    logic [31:0] v;
    bit e;
    env.apb.xfer(0, a, '0, 4'h0, v, e);
    n_read++;
    if (e) idn_env_log::err("regs", $sformatf("%s (%04h): PSLVERR on a read", what, a));
    else if (v !== exp)
      idn_env_log::err("regs", $sformatf(
                       "%s (%04h) reads %08h after reset, %08h expected", what, a, v, exp));
  endtask

  virtual task after_reset();
    logic [15:0] sq, cq;
    n_read = 0;
    chk(16'h0000, 32'h494E_4401, "ID");
    chk(16'h0004, {8'(CFG.GF_M), 8'(CFG.T_MAX), 8'(CFG.DIES_PER_CH), 8'(CFG.NUM_CH)}, "CFG0");
    chk(16'h0008, {16'(CFG.PAGE_BYTES / 8), 16'(CFG.SECTOR_BYTES)}, "CFG1");
    chk(16'h000C, {16'(CFG.BUF_SECTORS), 16'(CFG.NUM_TAGS)}, "CFG2");
    chk(16'h0010, {8'(CFG.NUM_SOLVERS), 8'(CFG.NUM_LANES), 16'(CFG.AXI_DW)}, "CFG3");
    chk(16'h0020, 32'h0000_0002, "CTRL");
    chk(16'h0024, 32'h0000_0001, "STATUS");
    chk(16'h0028, 32'h0000_0040, "ERASED_THRESH");
    chk(16'h002C, 32'(CFG.BUF_SECTORS / 2), "PROG_QUOTA");
    chk(16'h0030, 32'h0000_0008, "ADDR_FMT");
    chk(16'h0034, 32'h0400_03E8, "SUSP_CTRL");
    chk(16'h0040, 32'h0, "IRQ_STATUS");
    chk(16'h0044, 32'h0, "IRQ_MASK");
    chk(16'h0048, 32'h1, "IRQ_COAL_COUNT");
    chk(16'h004C, 32'h0, "IRQ_COAL_TIMEOUT");
    chk(16'h0050, 32'h0, "ERR_LOG0");
    chk(16'h0054, 32'h0, "ERR_LOG1");
    chk(16'h0058, 32'h0, "ABORT");
    for (int i = 0; i < 5; i++) chk(16'h0060 + 16'(4 * i), 32'h0, $sformatf("CMD_COUNT[%0d]", i));
    for (int c = 0; c < NUM_CH; c++)
      chk(16'h0080 + 16'(4 * c), 32'h0, $sformatf("DQ_BUSY[%0d]", c));
    for (int r = 0; r < 4; r++) begin
      sq = 16'h0100 + 16'(32 * r);
      cq = 16'h0200 + 16'(32 * r);
      chk(sq + 16'h00, 32'h0, $sformatf("SQ%0d_BASE_LO", r));
      chk(sq + 16'h04, 32'h0, $sformatf("SQ%0d_BASE_HI", r));
      chk(sq + 16'h08, 32'h0, $sformatf("SQ%0d_SIZE", r));
      chk(sq + 16'h0C, 32'h0, $sformatf("SQ%0d_TAIL", r));
      chk(sq + 16'h10, 32'h0, $sformatf("SQ%0d_HEAD", r));
      chk(sq + 16'h14, 32'h1, $sformatf("SQ%0d_WEIGHT", r));
      chk(sq + 16'h18, 32'h0, $sformatf("SQ%0d_CTRL", r));
      chk(cq + 16'h00, 32'h0, $sformatf("CQ%0d_BASE_LO", r));
      chk(cq + 16'h04, 32'h0, $sformatf("CQ%0d_BASE_HI", r));
      chk(cq + 16'h08, 32'h0, $sformatf("CQ%0d_SIZE", r));
      chk(cq + 16'h0C, 32'h0, $sformatf("CQ%0d_HEAD", r));
      chk(cq + 16'h10, 32'h0, $sformatf("CQ%0d_TAIL", r));
      chk(cq + 16'h14, 32'h0, $sformatf("CQ%0d_CTRL", r));
    end
    for (int i = 0; i < 24; i++)
      chk(16'h0400 + 16'(4 * i), {23'd0, OPC_EN_RESET[i], OPC_RESET[i]}, $sformatf(
          "opcode table entry %0d", i));
    for (int i = 0; i < 15; i++)
      chk(16'h0500 + 16'(4 * i), 32'(TIM_RST[i]), $sformatf("NAND timing %0d", i));
    for (int i = 0; i < 5; i++)
      chk(16'h0540 + 16'(4 * i), 32'(TMO_RST[i]), $sformatf("timeout %0d", i));
    for (int i = 0; i < 16; i++)
      chk(16'h0600 + 16'(4 * i), 32'h0, $sformatf("read-retry entry %0d", i));
    chk(16'h0640, 32'h0, "RETRY_DEFAULT");
    // Bandwidth regulators: BKT_CTRL, RD_RATE, RD_BURST, WR_RATE, WR_BURST of each ring at
    // 0x0300 + 0x20 * r, and NODATA_CHARGE at 0x0380, all zero (disabled).
    for (int r = 0; r < 4; r++)
      for (int k = 0; k < 5; k++)
        chk(16'h0300 + 16'(32 * r + 4 * k), 32'h0, $sformatf("regulator %0d word %0d", r, k));
    chk(16'h0380, 32'h0, "NODATA_CHARGE");
    idn_env_log::info("test", $sformatf("%0d registers read after reset", n_read));
  endtask

  task body();
    idn_cmd c = mk(IDN_OPC_READ_STATUS, 0, 2'b00, 0, 0);
    do_cmd(c, 0);
  endtask
endclass
