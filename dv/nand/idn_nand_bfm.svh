// idn_nand_bfm: a directed controller-side driver of the NAND PHY interface, used only by
// the model self-test. It drives phy_req_t after the rising edge (the PHY model samples at
// the falling edge) and spaces every beat by the programmed timings plus a margin, so that a
// correct die and PHY model report no error; a test can shorten one gap on purpose to check
// that the PHY model reports that timing.
class idn_nand_bfm;
  virtual idn_phy_if vif;
  idn_pkg::idn_ctl_t ctl;
  int unsigned lat;
  int unsigned cut_whr;  // cycles taken off T_WHR by the next dout (checker self-test)

  function new(virtual idn_phy_if vif, idn_pkg::idn_ctl_t ctl, int unsigned lat);
    this.vif = vif;
    this.ctl = ctl;
    this.lat = lat;
  endfunction

  function int unsigned tim(idn_pkg::idn_tim_e t);
    return ctl.tim[t];
  endfunction

  function logic [7:0] op(idn_pkg::idn_opt_e o);
    return ctl.opt[o].code;
  endfunction

  task idle(int unsigned n);
    repeat (n) begin
      @(posedge vif.clk);
      vif.req.we = '0;
      vif.req.re = '0;
      vif.req.cle = 0;
      vif.req.ale = 0;
      vif.req.dq_oe = 0;
      vif.req.dqs_oe = 0;
      vif.req.dqs_gate = 0;
    end
  endtask

  task init();
    vif.req = '0;
    vif.req.ce_n = '1;
    idle(2);
  endtask

  task sel(int unsigned d);
    @(posedge vif.clk);
    vif.req.ce_n = '1;
    vif.req.ce_n[d] = 1'b0;
    idle(tim(IDN_TIM_CS));
  endtask

  task desel();
    idle(tim(IDN_TIM_CH) + tim(IDN_TIM_RHW));
    @(posedge vif.clk);
    vif.req.ce_n = '1;
  endtask

  task ca(bit is_cmd, logic [7:0] b);
    @(posedge vif.clk);
    vif.req.cle = is_cmd;
    vif.req.ale = !is_cmd;
    vif.req.we = NB'(1);
    vif.req.re = '0;
    vif.req.dq = '0;
    vif.req.dq[0] = b;
    vif.req.dq_oe = 1;
    vif.req.dqs_oe = 0;
    vif.req.dqs_gate = 0;
    idle(tim(IDN_TIM_CA) - 1);
  endtask

  task cmd(logic [7:0] b);
    ca(1'b1, b);
  endtask

  task addr5(int unsigned col, int unsigned row);
    ca(1'b0, col[7:0]);
    ca(1'b0, col[15:8]);
    ca(1'b0, row[7:0]);
    ca(1'b0, row[15:8]);
    ca(1'b0, row[23:16]);
  endtask

  task addr3(int unsigned row);
    ca(1'b0, row[7:0]);
    ca(1'b0, row[15:8]);
    ca(1'b0, row[23:16]);
  endtask

  task din(byte unsigned d[]);
    idle(tim(IDN_TIM_ADL));
    for (int i = 0; i < d.size(); i += NB) begin
      @(posedge vif.clk);
      vif.req.cle = 0;
      vif.req.ale = 0;
      vif.req.dq_oe = 1;
      vif.req.dqs_oe = 1;
      vif.req.we = '0;
      for (int b = 0; b < NB; b++) begin
        if (i + b < d.size()) begin
          vif.req.we[b] = 1'b1;
          vif.req.dq[b] = d[i+b];
        end
      end
    end
    idle(1);
  endtask

  // Request n data-out bytes after wait_cyc idle cycles and collect them.
  task dout(int unsigned n, int unsigned wait_cyc, output byte unsigned d[]);
    int unsigned got, sent;
    d = new[n];
    got = 0;
    sent = 0;
    idle(wait_cyc - cut_whr);
    cut_whr = 0;
    while (got < n) begin
      @(posedge vif.clk);
      vif.req.cle = 0;
      vif.req.ale = 0;
      vif.req.we = '0;
      vif.req.dq_oe = 0;
      vif.req.dqs_oe = 0;
      vif.req.dqs_gate = 1;
      vif.req.re = '0;
      for (int b = 0; b < NB; b++) begin
        if (sent < n) begin
          vif.req.re[b] = 1'b1;
          sent++;
        end
      end
      // Bytes driven at the previous falling edge are visible now.
      for (int b = 0; b < NB; b++) begin
        if (vif.rsp.dq_valid[b] && got < n) begin
          d[got] = vif.rsp.dq[b];
          got++;
        end
      end
    end
    idle(tim(IDN_TIM_RHW));
  endtask

  task wait_ready(int unsigned d);
    idle(tim(IDN_TIM_WB) + 4);
    while (!vif.rsp.rb_n[d]) idle(1);
    idle(4 + tim(IDN_TIM_RR));
  endtask

  task status(int unsigned d, output logic [7:0] s);
    byte unsigned b[];
    sel(d);
    cmd(op(IDN_OPT_READ_STATUS));
    dout(1, tim(IDN_TIM_WHR), b);
    s = b[0];
    desel();
  endtask
endclass
