// idn_chan_dec_sink: the codec's decode-job input of one channel, with random back-pressure.
// Checks the valid/ready rule and records every accepted job with its cycle.
class idn_chan_dec_sink;
  virtual idn_chan_if vif;
  int unsigned p_ready = 100;
  idn_dec_job_t got[$];
  bit prev_v, prev_r;
  idn_dec_job_t prev_req;

  function new(virtual idn_chan_if vif);
    this.vif = vif;
  endfunction

  function void drive();
    vif.dec_job_ready = ($urandom_range(99) < p_ready);
  endfunction

  function void sample ();
    idn_dec_job_t q;
    bit v, r;
    q = vif.dec_job;
    v = vif.dec_job_valid;
    r = vif.dec_job_ready;
    if (!vif.rst_n) begin
      prev_v = 0;
      return;
    end
    if (prev_v && !prev_r && (!v || q != prev_req))
      idn_nand_log::err("dec", "decode job dropped or changed before ready");
    prev_v   = v;
    prev_r   = r;
    prev_req = q;
    if (v && r) got.push_back(q);
  endfunction
endclass
