// idn_codec_enc_driver: encode jobs on the encode port, as the decode driver: in order,
// valid and payload held until ready, optional random idle cycles.
class idn_codec_enc_driver;
  virtual idn_codec_if vif;
  idn_codec_sb sb;
  int unsigned gap_pct;
  idn_codec_job q[$];
  idn_codec_job cur;
  // Keep offering while the reset is applied (test reset_offer): a ready then is an error,
  // since the codec takes no job while the reset is applied.
  bit offer_in_reset;

  function new(virtual idn_codec_if vif, idn_codec_sb sb);
    this.vif = vif;
    this.sb  = sb;
    gap_pct  = 0;
  endfunction

  function void flush();
    q.delete();
    cur = null;
  endfunction

  function void drop_tag(int unsigned tag);
    idn_codec_job keep[$];
    foreach (q[i]) if (q[i].tag != tag) keep.push_back(q[i]);
    q = keep;
  endfunction

  function idn_pkg::idn_enc_job_t payload(idn_codec_job j);
    idn_pkg::idn_enc_job_t e;
    e.slot = idn_pkg::IDN_SLOT_W'(j.slot);
    e.tag = idn_pkg::IDN_TAG_W'(j.tag);
    e.sect = idn_pkg::IDN_SECT_W'(j.sect);
    e.t = idn_pkg::IDN_T_W'(j.t);
    e.atag = j.atag;
    return e;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n && !offer_in_reset) begin
        cur = null;
        vif.enc_job_valid <= 1'b0;
        continue;
      end
      if (cur == null && q.size() > 0 && $urandom_range(99) >= gap_pct) cur = q.pop_front();
      vif.enc_job_valid <= (cur != null);
      vif.enc_job <= (cur != null) ? payload(cur) : 'x;
      #1;
      if (cur != null && vif.enc_job_ready && !vif.rst_n) begin
        sb.error($sformatf("encode job taken while the reset is applied: %s", cur.str()));
      end else if (cur != null && vif.enc_job_ready) begin
        cur.t_accept = vif.cycle;
        sb.accepted(cur);
        cur = null;
      end
    end
  endtask
endclass
