// idn_chan_nxt_model: the buffer manager's next-slot lookup port. A lookup (slot) is taken
// in a cycle with ready high (random back-pressure) and answered lat cycles later, in order,
// with the next slot of the chain the test built; the last slot of a chain, or a slot in no
// chain, answers a slot that belongs to no chain handed out (a wrong walk then shows up as a
// write to a slot not handed to the channel).
class idn_chan_nxt_model;
  virtual idn_chan_if vif;
  int unsigned lat = 2;
  int unsigned p_ready = 100;
  idn_slot_t next[int];
  typedef struct {
    longint due;
    idn_slot_t s;
  } rsp_t;
  rsp_t rq[$];
  bit prev_v, prev_r;
  idn_slot_t prev_req;
  longint cyc;
  idn_slot_t dead = '1;  // answer past the end of a chain
  bit trace;  // +chan_trace: print every lookup

  function new(virtual idn_chan_if vif);
    this.vif = vif;
    trace = $test$plusargs("chan_trace");
  endfunction

  function void reset();
    rq.delete();
    prev_v = 0;
  endfunction

  function void drive();
    cyc++;
    vif.nxt_slot_ready = ($urandom_range(99) < p_ready);
    vif.nxt_rsp_valid = 1'b0;
    vif.nxt_rsp = '0;
    if (rq.size() != 0 && rq[0].due <= cyc) begin
      rsp_t r = rq.pop_front();
      vif.nxt_rsp_valid = 1'b1;
      vif.nxt_rsp = r.s;
    end
  endfunction

  function void sample ();
    idn_slot_t q;
    bit v, r;
    rsp_t e;
    q = vif.nxt_slot;
    v = vif.nxt_slot_valid;
    r = vif.nxt_slot_ready;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    if (prev_v && !prev_r && (!v || q != prev_req))
      idn_nand_log::err("nxt", "lookup dropped or changed before ready");
    prev_v   = v;
    prev_r   = r;
    prev_req = q;
    if (!(v && r)) return;
    e.due = cyc + lat;
    e.s   = next.exists(int'(q)) ? next[int'(q)] : dead;
    if (trace) idn_nand_log::info("nxt", $sformatf("lookup slot %0d -> %0d", q, e.s));
    rq.push_back(e);
  endfunction
endclass
