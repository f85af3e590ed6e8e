// idn_apb_agent: APB4 master driving the block's register port (host clock). One transfer
// at a time (a semaphore serializes the firmware's processes): setup phase, then access
// phase until PREADY; the completion is read from the interface's captured flag. Returns
// the read data and PSLVERR.
class idn_apb_agent;
  string name = "apb";
  virtual idn_apb_if vif;
  semaphore lock;
  int unsigned n_wr, n_rd;

  function new(virtual idn_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task init();
    vif.req = '0;
  endtask

  task xfer(bit wr, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
            output logic [31:0] rdata, output bit slverr);
    idn_pkg::idn_apb_req_t r;
    int unsigned n;
    lock.get();
    @(negedge vif.clk);
    r        = '0;
    r.psel   = 1;
    r.pwrite = wr;
    r.paddr  = addr;
    r.pwdata = wr ? wdata : '0;
    r.pstrb  = wr ? strb : '0;
    vif.req  = r;
    @(negedge vif.clk);
    r.penable = 1;
    vif.req = r;
    n = 0;
    do begin
      @(negedge vif.clk);
      n++;
      if (n > 1000) begin
        idn_env_log::err(name, $sformatf("no PREADY for address %04h", addr));
        break;
      end
    end while (!vif.done);
    rdata   = vif.rdata_q;
    slverr  = vif.slverr_q;
    vif.req = '0;
    if (wr) n_wr++;
    else n_rd++;
    lock.put();
  endtask

  task write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rd;
    bit e;
    xfer(1, addr, data, strb, rd, e);
    if (e) idn_env_log::err(name, $sformatf("PSLVERR on write %04h <- %08h", addr, data));
  endtask

  task read(logic [15:0] addr, output logic [31:0] data);
    bit e;
    xfer(0, addr, '0, '0, data, e);
    if (e) idn_env_log::err(name, $sformatf("PSLVERR on read %04h", addr));
  endtask
endclass
