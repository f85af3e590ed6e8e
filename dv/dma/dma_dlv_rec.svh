// dma_dlv_rec: one delivery as the scoreboard sees it.
// Function: the delivery, its ordinal and host bytes from the command's scatter list, the
//   slot image at the time of delivery, bytes written to host memory, write requests and
//   responses, the error mark and the outcome (free, DELIVERED, DRAINED accounting).
class dma_dlv_rec;
  int              idx;
  idn_deliver_t    d;
  idn_sgl_t        sgl;
  int unsigned     k;  // ordinal of the sector in the command's mask
  int unsigned     nbytes;
  int unsigned     stride;
  buf_word_t       img                                                                   [$];
  bit              presented;
  bit              accepted;
  longint unsigned acc_cycle;
  bit              bwritten[int];
  int unsigned     nwritten;
  int              wr_out;  // accepted write requests without a response
  int              wr_pres;
  int              wr_reqs;
  bit              err_resp;
  longint unsigned last_rsp_cycle;
  bit              marked;  // may be in error: busy at an error or abort, or inherited
  bit              mark_evt;  // busy when an error response or abort of its tag was seen
  longint unsigned mark_cycle;
  bit              must_fail;  // had an error response, or inherited the error
  bit              freed;
  longint unsigned free_cycle;
  bit              delivered;
  bit              drain_acc;  // covered by a DRAINED of its tag
  bit              drain_rep;  // reported a DRAINED (the event named its sector)
  bit              free_pres;  // its free was presented on the free port
  longint unsigned ret_cycle;  // cycle of its retire, from the free's first presentation
  bit              ret_exact;  // ret_cycle is the retire cycle (else an upper bound)
  bit              xacc;  // XOR: the sector accumulates (xctl of its scatter list)
  bit              xonly;  // accumulate-only: no host bytes
  int unsigned     rbytes;  // bytes of the slot the DMA reads
  int unsigned     nxw;  // XOR stream words seen

  function new(int idx, idn_deliver_t d, idn_sgl_t sgl);
    this.idx    = idx;
    this.d      = d;
    this.sgl    = sgl;
    this.k      = popcount_below(sgl.sect_mask, bit_of_dense(d.sect));
    this.xacc   = (sgl.xctl.xop != 0);
    this.xonly  = (sgl.xctl.xop == 2);
    this.rbytes = move_bytes(d.raw, d.t);
    this.nbytes = xonly ? 0 : rbytes;
    this.stride = stride_bytes(d.raw, d.t);
  endfunction

  function byte unsigned exp_byte(int unsigned o);
    if (d.erased) return 8'hFF;
    return img[o/WB][(o%WB)*8+:8];
  endfunction

  function bit busy();
    return accepted && !freed;
  endfunction

  function string name();
    return $sformatf(
        "delivery tag %0d sect %0d slot %0d (erased %0d, raw %0d, t %0d)",
        d.tag,
        d.sect,
        d.slot,
        d.erased,
        d.raw,
        d.t
    );
  endfunction
endclass
