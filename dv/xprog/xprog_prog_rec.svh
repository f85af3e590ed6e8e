// xprog_prog_rec: one program fetch as the scoreboard sees it.
// Function: the fetch, its XOR control and scatter list, the slot chain and per sector the
//   host addresses of its words (plain and accumulating programs) or the read-out it was
//   filled from (parity programs); what was written into each slot word, the stream-0 words
//   taken, the encode jobs, the abort and error marks and the outcome (prog_ready, events,
//   chain frees, poison and end word).
class xprog_prog_rec;
  int idx;
  idn_prog_fetch_t f;
  idn_sgl_t sgl;
  kind_e kind;
  abort_e abort_at;
  int unsigned abort_n;  // A_MID: words written before the abort
  int slots[$];
  int dense[$];
  int nsec;
  // progress
  bit accepted;
  longint unsigned acc_cycle;
  bit wr[int];  // key k * 256 + word
  int nwr;
  longint unsigned last_wr_cycle;
  bit rd_seen[$];  // a read request of the sector was presented
  int s0_taken[$];  // stream-0 words of the sector taken by the engine
  int nstream;
  bit stream_last;  // a word with last was taken
  bit end_word;  // the zero word with last of a failed accumulate was taken
  longint unsigned end_cycle;
  bit poisoned;  // xpoison of the context seen for this program
  longint unsigned poison_cycle;
  int sweep;  // parity: read-out whose words fill the slots (-1: none yet)
  int cut_sect;  // parity: the sector written after the abort's cut (-1: none)
  bit enc_seen[$];
  int enc_jobs;
  int enc_dones;
  // error and abort
  bit aborted;
  longint unsigned abort_cycle;
  bit err_axi;  // an error beat was written into a slot
  longint unsigned err_cycle;
  bit has_err_unit;  // an error unit lies in the host range
  bit xp;  // the fill's read-out was poisoned
  longint unsigned xp_cycle;
  // outcome
  int pulse_ok;
  int pulse_err;
  longint unsigned pulse_cycle;
  int ev_ready;
  int ev_axierr;
  int ev_xpoison;
  int ev_drained;
  int frees;
  bit freed[int];
  bit closed;

  function new(int idx, idn_prog_fetch_t f, idn_sgl_t sgl, kind_e kind, int slots[$]);
    this.idx   = idx;
    this.f     = f;
    this.sgl   = sgl;
    this.kind  = kind;
    this.slots = slots;
    sweep      = -1;
    cut_sect   = -1;
    abort_at   = A_NONE;
    for (int b = 0; b < IDN_SMASK_W; b++) begin
      if (f.sect_mask[b]) begin
        dense.push_back(dense_of_bit(b));
        rd_seen.push_back(1'b0);
        s0_taken.push_back(0);
        enc_seen.push_back(1'b0);
      end
    end
    nsec = dense.size();
  endfunction

  function string name();
    return $sformatf(
        "%s program %0d (tag %0d, ctx %0d, %0d sectors, head slot %0d)",
        kind_name(
            kind
        ),
        idx,
        f.tag,
        sgl.xctl.ctx,
        nsec,
        f.head_slot
    );
  endfunction

  function int unsigned total_words();
    return nsec * DATA_WORDS;
  endfunction

  function bit in_error();
    return aborted || err_axi || xp;
  endfunction

  // First cycle from which the program is marked in error (abort, error beat written or
  // poisoned read-out taken).
  function longint unsigned mark_cycle();
    longint unsigned m;
    m = '1;
    if (aborted && abort_cycle < m) m = abort_cycle;
    if (err_axi && err_cycle < m) m = err_cycle;
    if (xp && xp_cycle < m) m = xp_cycle;
    return m;
  endfunction

  // Host address of word w of the k-th selected sector (offset k * S in the scatter list).
  function longint unsigned host_addr(int k, int w, output bit ok);
    longint unsigned off;
    off = longint'(k) * SB + longint'(w) * WB;
    ok  = 1'b0;
    for (int j = 0; j < IDN_SEGS; j++) begin
      longint unsigned len;
      len = longint'(sgl.seg[j].len) * UNIT;
      if (len == 0) return 0;
      if (off < len) begin
        ok = 1'b1;
        return (longint'(sgl.seg[j].addr) << 6) + off;
      end
      off -= len;
    end
    return 0;
  endfunction
endclass
