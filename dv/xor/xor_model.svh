// xor_model: reference model of the XOR contexts, written from the specification.
// Function: the contents of every context as an associative array of words (a word never
//   written since the clear reads zero), the poison flag (set by reset and by the poison
//   port, cleared by a clear) and the outstanding accumulate count (plus one per accepted
//   accumulate command, minus one per accepted last word and per cancel) and the count of
//   outcomes pending (plus one per accumulate registered with its outcome, minus one per
//   outcome). Stream words are
//   applied when the engine accepts them: XOR commutes, so the order among accepted words
//   does not change the result.
class xor_model;
  buf_word_t mem[int];
  bit        poisoned [NCTX];
  int        cnt      [NCTX];
  int        ocnt     [NCTX];

  function new();
    reset();
  endfunction

  function void reset();
    mem.delete();
    foreach (poisoned[c]) poisoned[c] = 1'b1;
    foreach (cnt[c]) cnt[c] = 0;
    foreach (ocnt[c]) ocnt[c] = 0;
  endfunction

  static function int key(int unsigned ctx, int unsigned sect, int unsigned word);
    return (ctx * SECTS + sect) * DWORDS + word;
  endfunction

  function void clear(int unsigned ctx);
    for (int k = 0; k < CW; k++) begin
      if (mem.exists(ctx * CW + k)) mem.delete(ctx * CW + k);
    end
    poisoned[ctx] = 1'b0;
  endfunction

  function buf_word_t word(int unsigned ctx, int unsigned k);
    return mem.exists(ctx * CW + k) ? mem[ctx*CW+k] : '0;
  endfunction

  function void acc(xor_item_t it);
    int k = key(it.ctx, it.sect, it.word);
    mem[k] = word(it.ctx, it.sect * DWORDS + it.word) ^ it.data;
    if (it.last) cnt[it.ctx]--;
  endfunction
endclass
