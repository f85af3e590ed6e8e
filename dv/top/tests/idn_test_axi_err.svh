// idn_test_axi_err: AXI error responses on data (+mode=wr_slverr, wr_decerr, rd_slverr,
// rd_decerr). wr_*: a read whose host buffer answers the error on its first data write
// completes AXI_ERR, writes nothing after the completion and leaves the block usable: the
// same page read again completes OK. rd_*: a program whose host data read answers the
// error completes AXI_ERR; a following program to another page completes OK.
class idn_test_axi_err extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    string mode;
    int unsigned t = CFG.T_MAX;
    logic [1:0] resp;
    idn_cmd c;
    if (!$value$plusargs("mode=%s", mode)) mode = "wr_slverr";
    resp = (mode == "wr_decerr" || mode == "rd_decerr") ? IDN_AXI_DECERR : IDN_AXI_SLVERR;
    c = mk(IDN_OPC_PROGRAM, 0, 2'b01, 3, 4, '0, t);
    if (mode == "rd_slverr" || mode == "rd_decerr") begin
      env.fw.alloc(c, c.need_bytes());
      env.mem.add_err(c.seg[0].addr, c.seg[0].addr + 64, resp, 1, 0, 1);
      env.fw.submit(c, 0);
      env.refm.expect_axi_err(c);
      wait_done(c);
      c = mk(IDN_OPC_PROGRAM, 0, 2'b01, 3, 5, '0, t);
      do_cmd(c, 0);
      c = mk(IDN_OPC_READ, 0, 2'b01, 3, 5, '0, t);
      do_cmd(c, 0);
    end else begin
      do_cmd(c, 0);
      c = mk(IDN_OPC_READ, 0, 2'b01, 3, 4, '0, t);
      env.fw.alloc(c, c.need_bytes());
      env.mem.add_err(c.seg[0].addr, c.seg[0].addr + 64 * c.seg[0].len, resp, 0, 1, 1);
      env.fw.submit(c, 1);
      env.refm.expect_axi_err(c);
      wait_done(c);
      c = mk(IDN_OPC_READ, 0, 2'b01, 3, 4, '0, t);
      do_cmd(c, 1);
    end
  endtask
endclass
