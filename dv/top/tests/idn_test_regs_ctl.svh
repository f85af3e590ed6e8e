// idn_test_regs_ctl: control registers and ring errors against the register chapter:
// PROG_QUOTA accepts a value from PLANES x SPP up to BUF - PLANES x SPP and refuses a larger
// one (the register keeps its value, QUOTA_ERR is set and clears by writing 1); ADDR_FMT and SQ_WEIGHT read
// back (a weight stays in 1..255); an offset past a ring's last register is unmapped
// (PSLVERR); DQ_BUSY counts a read's bus cycles, a write to its first word clears every
// channel's counter and a write to another word is refused; a DECERR on a submission ring
// fetch stops that ring (SQ_CTRL, STATUS, SQ_FETCH_ERR, ERR_LOG1 code 2) until SQ_CTRL is
// written 0, and the command then completes; a SLVERR on a completion write stops that
// completion ring (CQ_CTRL, STATUS, CQ_WRITE_ERR, ERR_LOG1 code 3) until CQ_CTRL is written
// 0, and the completion then arrives; a read with read-retry enabled that needs no retry
// completes OK.
class idn_test_regs_ctl extends idn_test_base;
  localparam int unsigned QUOTA_MAX = CFG.BUF_SECTORS - CFG.PLANES * SPP;
  localparam int unsigned QUOTA_MIN = CFG.PLANES * SPP;  // one two-plane full-page program
  localparam int unsigned QUOTA_MID = QUOTA_MIN + (QUOTA_MAX - QUOTA_MIN) / 2;
  localparam int unsigned ST_SQ_STOP = 8;  // STATUS: first SQ stopped bit
  localparam int unsigned ST_CQ_STOP = 12;  // STATUS: first CQ stopped bit
  localparam int unsigned IRQ_QUOTA_ERR = 12;
  localparam int unsigned ERR_SQ_FETCH = 2;  // ERR_LOG1 error codes
  localparam int unsigned ERR_CQ_WRITE = 3;
  localparam int unsigned POLL_MAX = 4000;  // register reads while waiting for a stop

  function new(idn_env env);
    super.new(env);
  endfunction

  task chk(logic [15:0] a, logic [31:0] exp, logic [31:0] mask, string what);
    logic [31:0] v;
    env.regs.read(a, v);
    if ((v & mask) != (exp & mask))
      idn_env_log::err(
          "regs_ctl", $sformatf(
          "%s: register %04h reads %08h, %08h expected (mask %08h)", what, a, v, exp, mask));
  endtask

  // Reads register a until (value & mask) == exp or POLL_MAX reads passed.
  task wait_reg(logic [15:0] a, logic [31:0] exp, logic [31:0] mask, string what);
    logic [31:0] v;
    for (int i = 0; i < POLL_MAX; i++) begin
      env.regs.read(a, v);
      if ((v & mask) == (exp & mask)) return;
    end
    idn_env_log::err("regs_ctl", $sformatf(
                     "%s: register %04h reads %08h after %0d reads, %08h expected (mask %08h)",
                     what,
                     a,
                     v,
                     POLL_MAX,
                     exp,
                     mask
                     ));
  endtask

  task body();
    logic [31:0] v;
    logic [31:0] w;
    logic [31:0] sum;
    bit e;
    idn_cmd c;
    int unsigned r;
    longint a;

    // PROG_QUOTA: a value in range is taken, one above the maximum is refused.
    env.regs.write(idn_reg_model::PROG_QUOTA, 32'(QUOTA_MID));
    chk(idn_reg_model::PROG_QUOTA, 32'(QUOTA_MID), 32'h3FF, "quota in range");
    chk(idn_reg_model::IRQ_STATUS, 32'h0, 32'(1) << IRQ_QUOTA_ERR, "no QUOTA_ERR");
    env.apb.write(idn_reg_model::PROG_QUOTA, 32'(QUOTA_MAX + 1));
    chk(idn_reg_model::PROG_QUOTA, 32'(QUOTA_MID), 32'h3FF, "quota refused");
    chk(idn_reg_model::IRQ_STATUS, 32'(1) << IRQ_QUOTA_ERR, 32'(1) << IRQ_QUOTA_ERR, "QUOTA_ERR");
    env.apb.write(idn_reg_model::IRQ_STATUS, 32'(1) << IRQ_QUOTA_ERR);
    chk(idn_reg_model::IRQ_STATUS, 32'h0, 32'(1) << IRQ_QUOTA_ERR, "QUOTA_ERR cleared");
    env.regs.write(idn_reg_model::PROG_QUOTA, 32'(QUOTA_MAX));
    chk(idn_reg_model::PROG_QUOTA, 32'(QUOTA_MAX), 32'h3FF, "quota at the maximum");
    env.regs.write(idn_reg_model::PROG_QUOTA, 32'(CFG.BUF_SECTORS / 2));

    // ADDR_FMT and SQ_WEIGHT read back; a weight of 0 is outside 1..255.
    env.regs.write(idn_reg_model::ADDR_FMT, 32'h9);
    chk(idn_reg_model::ADDR_FMT, 32'h9, 32'hF, "ADDR_FMT");
    env.regs.write(idn_reg_model::ADDR_FMT, 32'h8);
    chk(idn_reg_model::ADDR_FMT, 32'h8, 32'hF, "ADDR_FMT restored");
    v = env.regs.get(env.regs.sq(1, idn_reg_model::SQ_WEIGHT));
    env.apb.write(env.regs.sq(1, idn_reg_model::SQ_WEIGHT), 32'h0);
    env.regs.read(env.regs.sq(1, idn_reg_model::SQ_WEIGHT), w);
    if (w[7:0] == 8'd0) idn_env_log::err("regs_ctl", "SQ_WEIGHT reads 0 (range 1..255)");
    env.regs.write(env.regs.sq(1, idn_reg_model::SQ_WEIGHT), v);

    // Offsets past the last register of a ring's window are unmapped: PSLVERR.
    env.apb.xfer(0, env.regs.sq(0, 16'h1C), 32'h0, 4'hF, v, e);
    if (!e) idn_env_log::err("regs_ctl", "read of SQ0 offset 1C: no PSLVERR");
    env.apb.xfer(0, env.regs.cq(1, 16'h18), 32'h0, 4'hF, v, e);
    if (!e) idn_env_log::err("regs_ctl", "read of CQ1 offset 18: no PSLVERR");
    env.apb.xfer(1, env.regs.cq(1, 16'h1C), 32'h0, 4'hF, v, e);
    if (!e) idn_env_log::err("regs_ctl", "write of CQ1 offset 1C: no PSLVERR");

    // DQ_BUSY: a read drives the bus; a write to the first word clears all channels.
    c = mk(IDN_OPC_PROGRAM, 0, 2'b01, 2, 0);
    do_cmd(c, 0);
    c = mk(IDN_OPC_PROGRAM, 1, 2'b01, 2, 1);
    do_cmd(c, 0);
    c = mk(IDN_OPC_READ, 0, 2'b01, 2, 0);
    do_cmd(c, 0);
    sum = 0;
    for (int ch = 0; ch < CFG.NUM_CH; ch++) begin
      env.regs.read(idn_reg_model::DQ_BUSY + 16'(4 * ch), v);
      sum |= v;
    end
    if (sum == 0) idn_env_log::err("regs_ctl", "DQ_BUSY zero on every channel after a read");
    env.apb.xfer(1, idn_reg_model::DQ_BUSY + 16'h4, 32'h0, 4'hF, v, e);
    if (!e) idn_env_log::err("regs_ctl", "write to DQ_BUSY[1]: no PSLVERR");
    env.apb.write(idn_reg_model::DQ_BUSY, 32'h0);
    for (int ch = 0; ch < CFG.NUM_CH; ch++)
      chk(idn_reg_model::DQ_BUSY + 16'(4 * ch), 32'h0, '1, "DQ_BUSY cleared");

    // DECERR on a fetch of submission ring 2: the ring stops until SQ_CTRL is written 0.
    r = 2;
    env.fw.err_irq_seen = 0;
    env.sb.expect_err_irq++;
    a = env.fw.sq_base[r] + 64 * env.fw.sq_tail[r];
    env.mem.add_err(a, a + 64, IDN_AXI_DECERR, 1, 0, 1);
    c = mk(IDN_OPC_READ, 1, 2'b01, 2, 1);
    env.fw.submit(c, r);
    wait_reg(env.regs.sq(r, idn_reg_model::SQ_CTRL), 32'h1, 32'h1, "SQ_CTRL stopped");
    chk(idn_reg_model::STATUS, 32'(1) << (ST_SQ_STOP + r), 32'hFF00, "STATUS SQ stopped");
    chk(idn_reg_model::ERR_LOG1, ERR_SQ_FETCH, 32'hFF, "ERR_LOG1 SQ fetch error");
    chk(idn_reg_model::ERR_LOG0, 32'(r) << 8, 32'h300, "ERR_LOG0 ring");
    repeat (200) @(negedge env.evif.clk_host);
    if (c.done) idn_env_log::err("regs_ctl", "command completed while its ring was stopped");
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_SQ_FETCH_ERR])
      idn_env_log::err("regs_ctl", "no SQ_FETCH_ERR interrupt");
    env.regs.write(env.regs.sq(r, idn_reg_model::SQ_CTRL), 32'h0);
    wait_done(c);
    chk(env.regs.sq(r, idn_reg_model::SQ_CTRL), 32'h0, 32'h1, "SQ_CTRL restarted");

    // SLVERR on a completion write of ring 3: that ring stops until CQ_CTRL is written 0.
    r = 3;
    env.fw.wait_idle();
    env.fw.err_irq_seen = 0;
    env.sb.expect_err_irq++;
    a = env.fw.cq_base[r] + 16 * env.fw.cq_head[r];
    env.mem.add_err(a, a + 16, IDN_AXI_SLVERR, 0, 1, 1);
    c = mk(IDN_OPC_READ, 1, 2'b01, 2, 1);
    env.fw.submit(c, r);
    wait_reg(env.regs.cq(r, idn_reg_model::CQ_CTRL), 32'h1, 32'h1, "CQ_CTRL stopped");
    chk(idn_reg_model::STATUS, 32'(1) << (ST_CQ_STOP + r), 32'hFF00, "STATUS CQ stopped");
    chk(idn_reg_model::ERR_LOG1, ERR_CQ_WRITE, 32'hFF, "ERR_LOG1 CQ write error");
    repeat (200) @(negedge env.evif.clk_host);
    if (c.done) idn_env_log::err("regs_ctl", "completion reaped while its ring was stopped");
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CQ_WRITE_ERR])
      idn_env_log::err("regs_ctl", "no CQ_WRITE_ERR interrupt");
    env.regs.write(env.regs.cq(r, idn_reg_model::CQ_CTRL), 32'h0);
    wait_done(c);
    chk(env.regs.cq(r, idn_reg_model::CQ_CTRL), 32'h0, 32'h1, "CQ_CTRL restarted");

    // Read-retry enabled on a clean read: no attempt is needed.
    c = mk(IDN_OPC_READ, 0, 2'b01, 2, 0);
    c.retry_ctl = 8'h83;
    do_cmd(c, 1);
    chk(idn_reg_model::STATUS, 32'h0, 32'hFF00, "no ring stopped at the end");
  endtask
endclass
