// idn_chan_buf_model: the buffer manager seen through one client port. A request is granted
// in a cycle with ready high (random back-pressure, p_ready percent); a read returns its
// word lat cycles after the grant, in request order, with no back-pressure. Checks the
// valid/ready rule (valid and payload held until ready), the word index, and that writes go
// only to slots the test has handed to the channel (allowed).
class idn_chan_buf_model;
  virtual idn_chan_if vif;
  int unsigned lat = 2;
  int unsigned p_ready = 100;
  buf_word_t mem[int];
  bit allowed[int];
  typedef struct {
    longint due;
    buf_word_t d;
  } rsp_t;
  rsp_t rq[$];
  bit prev_v, prev_r;
  buf_req_t prev_req;
  longint cyc;
  int unsigned n_wr, n_rd;

  function new(virtual idn_chan_if vif);
    this.vif = vif;
  endfunction

  static function int key(int unsigned slot, int unsigned word);
    return int'(slot) * 128 + int'(word);
  endfunction

  function void reset();
    rq.delete();
    prev_v = 0;
  endfunction

  function void drive();
    cyc++;
    vif.buf_req_ready = ($urandom_range(99) < p_ready);
    vif.buf_rsp_valid = 1'b0;
    vif.buf_rsp = '0;
    if (rq.size() != 0 && rq[0].due <= cyc) begin
      rsp_t r = rq.pop_front();
      if (r.due != cyc) idn_nand_log::err("buf", "response pipeline out of order");
      vif.buf_rsp_valid = 1'b1;
      vif.buf_rsp.rdata = r.d;
    end
  endfunction

  function void sample ();
    buf_req_t q;
    bit v, r;
    int k;
    q = vif.buf_req;
    v = vif.buf_req_valid;
    r = vif.buf_req_ready;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    if (prev_v && !prev_r && (!v || q != prev_req))
      idn_nand_log::err("buf", "request dropped or changed before ready");
    prev_v   = v;
    prev_r   = r;
    prev_req = q;
    if (!(v && r)) return;
    if (q.word >= idn_slot_words(CFG))
      idn_nand_log::err("buf", $sformatf("word index %0d beyond the slot", q.word));
    k = key(q.slot, q.word);
    if (q.we) begin
      n_wr++;
      if (!allowed.exists(int'(q.slot)))
        idn_nand_log::err("buf", $sformatf("write to slot %0d not handed to the channel", q.slot));
      mem[k] = q.wdata;
    end else begin
      rsp_t e;
      n_rd++;
      e.due = cyc + lat;
      if (mem.exists(k)) e.d = mem[k];
      else for (int i = 0; i < CFG.AXI_DW / 32; i++) e.d[32*i+:32] = $urandom;
      rq.push_back(e);
    end
  endfunction

  function void write_bytes(int unsigned slot, byte unsigned b[]);
    int unsigned wb = CFG.AXI_DW / 8;
    for (int unsigned w = 0; w < (b.size() + wb - 1) / wb; w++) begin
      buf_word_t x = '0;
      for (int unsigned i = 0; i < wb; i++) if (w * wb + i < b.size()) x[8*i+:8] = b[w*wb+i];
      mem[key(slot, w)] = x;
    end
  endfunction

  // n bytes of a slot; missing words read as X (reported by the caller's compare).
  function void read_bytes(int unsigned slot, int unsigned n, ref logic [7:0] b[]);
    int unsigned wb = CFG.AXI_DW / 8;
    b = new[n];
    for (int unsigned i = 0; i < n; i++) begin
      int k = key(slot, i / wb);
      b[i] = mem.exists(k) ? mem[k][8*(i%wb)+:8] : 8'hxx;
    end
  endfunction
endclass
