// idn_codec_dec_driver: decode jobs of one channel port. Offers the queued jobs in order,
// holds valid and the payload until ready, with random idle cycles (gap_pct per cycle) when
// gaps are on. Reports each accepted job to the scoreboard.
class idn_codec_dec_driver;
  virtual idn_codec_if vif;
  idn_codec_sb sb;
  int unsigned ch;
  int unsigned gap_pct;
  idn_codec_job q[$];
  idn_codec_job cur;
  // Keep offering while the reset is applied (test reset_offer): a ready then is an error,
  // since the codec takes no job while the reset is applied.
  bit offer_in_reset;

  function new(virtual idn_codec_if vif, idn_codec_sb sb, int unsigned ch);
    this.vif = vif;
    this.sb  = sb;
    this.ch  = ch;
    gap_pct  = 0;
  endfunction

  function void flush();
    q.delete();
    cur = null;
  endfunction

  // Drops queued jobs of a tag (an abort reaches the producers of jobs too)
  function void drop_tag(int unsigned tag);
    idn_codec_job keep[$];
    foreach (q[i]) if (q[i].tag != tag) keep.push_back(q[i]);
    q = keep;
  endfunction

  function idn_pkg::idn_dec_job_t payload(idn_codec_job j);
    idn_pkg::idn_dec_job_t d;
    d.slot = idn_pkg::IDN_SLOT_W'(j.slot);
    d.tag = idn_pkg::IDN_TAG_W'(j.tag);
    d.sect = idn_pkg::IDN_SECT_W'(j.sect);
    d.t = idn_pkg::IDN_T_W'(j.t);
    d.zero_cnt = idn_pkg::IDN_ZCNT_W'(j.zero_cnt);
    d.atag = j.atag;
    d.ch = idn_pkg::IDN_CH_W'(ch);
    d.raw = j.raw;
    return d;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n && !offer_in_reset) begin
        cur = null;
        vif.dec_job_valid[ch] <= 1'b0;
        continue;
      end
      if (cur == null && q.size() > 0 && $urandom_range(99) >= gap_pct) cur = q.pop_front();
      vif.dec_job_valid[ch] <= (cur != null);
      vif.dec_job[ch] <= (cur != null) ? payload(cur) : 'x;
      #1;
      if (cur != null && vif.dec_job_ready[ch] && !vif.rst_n) begin
        sb.error($sformatf("decode job taken while the reset is applied: %s", cur.str()));
      end else if (cur != null && vif.dec_job_ready[ch]) begin
        cur.t_accept = vif.cycle;
        sb.accepted(cur);
        cur = null;
      end
    end
  endtask
endclass
