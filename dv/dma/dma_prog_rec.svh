// dma_prog_rec: one program fetch as the scoreboard sees it.
// Function: the fetch, its scatter list, the slot chain and per sector the expected slot
//   words, words written, encode job and encode done; the program's error or abort mark and
//   its outcome (prog_ready, events, chain frees). A copyback's re-encode fetch (reenc) has
//   no scatter list and its sectors count as landed at its acceptance (the slots already
//   hold the corrected data); a discard fetch (reenc and discard) is in error from its
//   acceptance (copyback chapter, DMA).
class dma_prog_rec;
  int              idx;
  idn_prog_fetch_t f;
  idn_sgl_t        sgl;
  int              nsec;
  int              slots                                                                     [$];
  int              bits                                                                      [$];
  int              dense                                                                     [$];
  int unsigned     mbytes;  // bytes per sector in the slot (S or A(t))
  int unsigned     mwords;  // slot words the sector fills
  int unsigned     stride;  // host bytes per sector
  // progress
  bit              presented;
  bit              accepted;
  longint unsigned acc_cycle;
  int              words                                                                     [$];
  bit              wmask[int];  // key k * 128 + word
  longint unsigned last_wr                                                                   [$];
  bit              enc_seen                                                                  [$];
  bit              enc_done                                                                  [$];
  int              enc_out;
  int              rd_out;  // beats of accepted read requests not yet returned
  int              rd_pres;  // read requests presented, not accepted
  bit              all_done;  // every sector done (raw: landed; ECC: encoded)
  longint unsigned done_cycle;
  // error and abort
  bit              err_axi;  // an error beat was written into a slot
  bit              err_words[int];  // slot words (k * 128 + word) of beats returned with err
  longint unsigned err_cycle;
  bit              aborted;
  longint unsigned abort_cycle;
  bit              expect_err;  // injected error unit in its host range
  // outcome
  int              frees;
  int              ev_ready;
  int              ev_axierr;
  int              ev_drained;
  int              pulse_ok;
  int              pulse_err;
  bit              closed;
  bit              chan_freed;
  bit              tag_rel;  // the test gave the tag back to its pool

  function new(int idx, idn_prog_fetch_t f, idn_sgl_t sgl, int slots[$]);
    this.idx    = idx;
    this.f      = f;
    this.sgl    = sgl;
    this.slots  = slots;
    this.mbytes = move_bytes(f.raw, f.t);
    this.mwords = move_words(f.raw, f.t);
    this.stride = stride_bytes(f.raw, f.t);
    for (int b = 0; b < IDN_SMASK_W; b++) begin
      if (f.sect_mask[b]) begin
        bits.push_back(b);
        dense.push_back(dense_of_bit(b));
        words.push_back(0);
        last_wr.push_back(0);
        enc_seen.push_back(1'b0);
        enc_done.push_back(1'b0);
      end
    end
    nsec = bits.size();
    if (f.reenc) foreach (words[k]) words[k] = mwords;
  endfunction

  // A discard fetch: taken in error, no sector (copyback chapter, DMA).
  function bit is_discard();
    return f.reenc && f.discard;
  endfunction

  function bit in_error();
    return err_axi || aborted || is_discard();
  endfunction

  // First cycle the program was marked in error (AXI error beat, abort, or the acceptance
  // of a discard fetch).
  function longint unsigned mark_cycle();
    if (is_discard()) return acc_cycle;
    if (err_axi && aborted) return (err_cycle < abort_cycle) ? err_cycle : abort_cycle;
    return err_axi ? err_cycle : abort_cycle;
  endfunction

  // The error outcome is required: an error beat, a discard fetch, or an abort that came
  // before the program's last sector was done.
  function bit must_err();
    if (err_axi || is_discard()) return 1'b1;
    if (aborted && (!all_done || (done_cycle + SLACK > abort_cycle))) return 1'b1;
    return 1'b0;
  endfunction

  function bit may_err();
    return err_axi || aborted || is_discard();
  endfunction

  function string name();
    return $sformatf(
        "%s tag %0d (head slot %0d, mask %08h, raw %0d, t %0d)",
        is_discard() ? "discard fetch" : f.reenc ? "re-encode fetch" : "program",
        f.tag,
        f.head_slot,
        f.sect_mask,
        f.raw,
        f.t
    );
  endfunction
endclass
