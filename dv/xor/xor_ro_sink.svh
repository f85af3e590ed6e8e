// xor_ro_sink: consumer of the read-out stream.
// Function: holds ready low in busy_pct percent of the cycles (random back-pressure) and
//   collects every accepted beat with its cycle; a beat offered while no read-out is
//   expected fails the test.
class xor_ro_sink;
  virtual idn_xor_if    vif;
  xor_sb                sb;
  int unsigned          busy_pct;
  bit                   expect_beats;
  idn_pkg::idn_xor_ro_t ro           [$];
  buf_word_t            data         [$];
  longint unsigned      cyc          [$];

  function new(virtual idn_xor_if vif, xor_sb sb);
    this.vif = vif;
    this.sb  = sb;
    busy_pct = 0;
  endfunction

  function void flush();
    ro.delete();
    data.delete();
    cyc.delete();
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      vif.ro_ready = ($urandom_range(99) >= busy_pct);
      @(posedge vif.clk);
      if (vif.ro_valid && vif.rst_n) begin
        if (!expect_beats) sb.fail("read-out beat without a read-out command");
        if (vif.ro_ready) begin
          ro.push_back(vif.ro);
          data.push_back(vif.ro_data);
          cyc.push_back(vif.cycle);
        end
      end
    end
  endtask
endclass
