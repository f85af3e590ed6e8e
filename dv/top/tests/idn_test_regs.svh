// idn_test_regs: register layer against the register chapter: identity and configuration
// readback, reset values of the tables and control registers (after the firmware's ring
// setup), write and readback of RW registers, byte strobes, PSLVERR on a write to a
// read-only register and on unmapped addresses, and a doorbell register that reads back.
// PROG_QUOTA: writes below, at and above both bounds (at least one two-plane full-page
// program, at most the buffer less one two-plane full-page read); a refused write keeps the
// value and sets IRQ_STATUS.QUOTA_ERR, an accepted one does not.
class idn_test_regs extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task chk(logic [15:0] a, logic [31:0] exp, logic [31:0] mask = '1);
    logic [31:0] v;
    env.regs.read(a, v);
    if ((v & mask) != (exp & mask))
      idn_env_log::err("regs", $sformatf(
                       "register %04h reads %08h, %08h expected (mask %08h)", a, v, exp, mask));
  endtask

  task chk_err(bit wr, logic [15:0] a);
    logic [31:0] v;
    bit e;
    env.apb.xfer(wr, a, 32'h1234_5678, 4'hF, v, e);
    if (!e) idn_env_log::err("regs", $sformatf("%s %04h: no PSLVERR", wr ? "write" : "read", a));
  endtask

  task body();
    logic [15:0] a;
    // Every register the mirror knows, at its reset or programmed value.
    foreach (env.regs.mirror[k]) begin
      a = k;
      chk(a, env.regs.mirror[k]);
    end
    // RW registers: write, read back, restore.
    chk_rw(idn_reg_model::ERASED_THRESH, 32'h0000_1234, 32'h0000_3FFF);
    chk_rw(idn_reg_model::IRQ_COAL_TIMEOUT, 32'hA5A5_0F0F, 32'hFFFF_FFFF);
    chk_rw(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_I), 32'h0000_0077, 32'h0000_FFFF);
    chk_rw(idn_reg_model::RETRY0 + 16'(4 * 5), 32'hDEAD_BEEF, 32'hFFFF_FFFF);
    chk_rw(env.regs.sq(2, idn_reg_model::SQ_WEIGHT), 32'h0000_0033, 32'h0000_00FF);
    // Byte strobes: only byte 0 of ERASED_THRESH changes.
    env.apb.write(idn_reg_model::ERASED_THRESH, 32'h0000_0040);
    env.apb.write(idn_reg_model::ERASED_THRESH, 32'h0000_2233, 4'b0001);
    chk(idn_reg_model::ERASED_THRESH, 32'h0000_0033, 32'h0000_3FFF);
    env.regs.write(idn_reg_model::ERASED_THRESH, 32'h0000_0040);
    // PSLVERR: read-only register, unmapped addresses.
    chk_err(1, idn_reg_model::ID);
    chk_err(1, idn_reg_model::CFG2);
    chk_err(0, 16'h3000);
    chk_err(1, 16'h3000);
    chk(idn_reg_model::ID, idn_reg_model::ID_VALUE);
    chk_quota();
    // Idle with no command in the block.
    chk(idn_reg_model::STATUS, 32'h1, 32'h1);
    chk_desc_layout();
  endtask

  // The firmware's byte packing of a descriptor against the shared package's struct.
  function void chk_desc_layout();
    idn_cmd c = mk(IDN_OPC_READ, 3, 2'b10, 16'hBEEF, 16'h0123, 32'h8421_0000, 17);
    byte unsigned d[64];
    logic [511:0] v;
    idn_desc_t s;
    idn_cmd::seg_t g;
    c.tag = 8'hA5;
    c.retry_ctl = 8'h85;
    c.retry_first = 8'h07;
    c.feat_addr = 8'h3C;
    g.addr = 64'h0000_7654_3210_FFC0;
    g.len = 64;
    c.seg.push_back(g);
    g.addr = 64'h0000_0000_0000_1040;
    g.len  = 3;
    c.seg.push_back(g);
    c.pack(d);
    foreach (d[i]) v[8*i+:8] = d[i];
    s = v;
    if (s.hdr.opcode != 4'(IDN_OPC_READ) || s.hdr.flags != 4'h1 || s.hdr.tag != 8'hA5 ||
        s.hdr.die != 3 || s.hdr.plane_mask != 8'h02 || s.hdr.block != 16'hBEEF ||
        s.hdr.page != 16'h0123 || s.hdr.sect_mask != 32'h8421_0000 || s.hdr.t != 17 ||
        s.hdr.retry_ctl != 8'h85 || s.hdr.retry_first != 8'h07 || s.hdr.feat_addr != 8'h3C)
      idn_env_log::err("regs", $sformatf(
                       "descriptor header packing differs from idn_desc_t: %p", s.hdr));
    if (s.seg[0].len != 64 || s.seg[0].addr != 41'(64'h0000_7654_3210_FFC0 >> 6) ||
        s.seg[1].len != 3 || s.seg[1].addr != 41'(64'h1040 >> 6) || s.seg[2].len != 0)
      idn_env_log::err("regs", "descriptor segment packing differs from idn_desc_t");
  endfunction

  // Bounds from the register chapter, not from the design: the smallest quota takes one
  // program of every plane of a full page, the largest leaves one such read.
  localparam int unsigned QUOTA_ERR = 12;
  localparam int unsigned Q_MIN = CFG.PLANES * SPP;
  localparam int unsigned Q_MAX = CFG.BUF_SECTORS - CFG.PLANES * SPP;

  task chk_quota();
    logic [31:0] old = env.regs.get(idn_reg_model::PROG_QUOTA);
    logic [31:0] cur = old;
    int unsigned vals[$];
    vals = {0, Q_MIN - 1, Q_MIN, Q_MIN + 1, Q_MAX - 1, Q_MAX, Q_MAX + 1, 1023};
    foreach (vals[i]) begin
      logic [31:0] st;
      bit ok = (vals[i] >= Q_MIN) && (vals[i] <= Q_MAX);
      env.apb.write(idn_reg_model::IRQ_STATUS, 32'(1 << QUOTA_ERR));
      env.apb.write(idn_reg_model::PROG_QUOTA, 32'(vals[i]));
      if (ok) cur = 32'(vals[i]);
      chk(idn_reg_model::PROG_QUOTA, cur);
      env.regs.read(idn_reg_model::IRQ_STATUS, st);
      if (st[QUOTA_ERR] == ok)
        idn_env_log::err("regs", $sformatf(
                         "PROG_QUOTA write of %0d (bounds %0d..%0d): QUOTA_ERR %0d",
                         vals[i],
                         Q_MIN,
                         Q_MAX,
                         st[QUOTA_ERR]
                         ));
    end
    env.apb.write(idn_reg_model::IRQ_STATUS, 32'(1 << QUOTA_ERR));
    env.regs.write(idn_reg_model::PROG_QUOTA, old);
    chk(idn_reg_model::PROG_QUOTA, old);
  endtask

  task chk_rw(logic [15:0] a, logic [31:0] v, logic [31:0] mask);
    logic [31:0] old = env.regs.get(a);
    env.regs.write(a, v);
    chk(a, v, mask);
    env.regs.write(a, old);
    chk(a, old, mask);
  endtask
endclass
