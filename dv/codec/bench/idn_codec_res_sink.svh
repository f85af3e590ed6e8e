// idn_codec_res_sink: the sector result and encode done outputs. Ready is random per cycle
// (ready_pct); every transfer goes to the scoreboard with the cycle where its valid rose.
class idn_codec_res_sink;
  virtual idn_codec_if vif;
  idn_codec_sb sb;
  int unsigned ready_pct;
  longint res_rise;  // cycle where the current sector result's valid rose
  longint enc_rise;
  bit res_was;
  bit enc_was;

  function new(virtual idn_codec_if vif, idn_codec_sb sb);
    this.vif  = vif;
    this.sb   = sb;
    ready_pct = 100;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        vif.sec_res_ready  <= 1'b0;
        vif.enc_done_ready <= 1'b0;
        res_was = 1'b0;
        enc_was = 1'b0;
        continue;
      end
      vif.sec_res_ready  <= ($urandom_range(99) < ready_pct);
      vif.enc_done_ready <= ($urandom_range(99) < ready_pct);
      #1;
      if (vif.sec_res_valid && !res_was) res_rise = vif.cycle;
      if (vif.enc_done_valid && !enc_was) enc_rise = vif.cycle;
      res_was = vif.sec_res_valid && !vif.sec_res_ready;
      enc_was = vif.enc_done_valid && !vif.enc_done_ready;
      if (vif.sec_res_valid && vif.sec_res_ready) sb.sec_result(vif.sec_res, res_rise);
      if (vif.enc_done_valid && vif.enc_done_ready) sb.enc_result(vif.enc_done, enc_rise);
    end
  endtask
endclass
