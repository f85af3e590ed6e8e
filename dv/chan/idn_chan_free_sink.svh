// idn_chan_free_sink: the buffer manager's free port of one channel (program slots), with
// random back-pressure. Checks the valid/ready rule and records every accepted free.
class idn_chan_free_sink;
  virtual idn_chan_if vif;
  int unsigned p_ready = 100;
  idn_free_req_t got[$];
  bit prev_v, prev_r;
  idn_free_req_t prev_req;

  function new(virtual idn_chan_if vif);
    this.vif = vif;
  endfunction

  function void drive();
    vif.free_ready = ($urandom_range(99) < p_ready);
  endfunction

  function void sample ();
    idn_free_req_t q;
    bit v, r;
    q = vif.free;
    v = vif.free_valid;
    r = vif.free_ready;
    if (!vif.rst_n) begin
      prev_v = 0;
      return;
    end
    if (prev_v && !prev_r && (!v || q != prev_req))
      idn_nand_log::err("free", "free dropped or changed before ready");
    prev_v   = v;
    prev_r   = r;
    prev_req = q;
    if (v && r) got.push_back(q);
  endfunction
endclass
