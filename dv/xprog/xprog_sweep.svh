// xprog_sweep: one context read taken by the engine model and its read-out.
// Function: the requester the selector took it from, the context, whether the context was
//   poisoned at the read (one beat, poison and last, zero data) and the beats sent and taken.
class xprog_sweep;
  int              id;
  int              req;  // 0 read-out unit, 1 parity fill
  int unsigned     ctx;
  bit              poison;
  longint unsigned take_cycle;
  int              sent;  // beats taken by the selector from the engine
  int              got;  // beats taken by the requester
  int              prog;  // parity fill: program that claimed it (-1: none)
  longint unsigned end_cycle;  // its last beat taken
  bit              done;
  bit              dropped;  // cut by a reset

  function new(int id, int req, int unsigned ctx, bit poison, longint unsigned cyc);
    this.id         = id;
    this.req        = req;
    this.ctx        = ctx;
    this.poison     = poison;
    this.take_cycle = cyc;
    prog            = -1;
  endfunction

  function int unsigned beats();
    return poison ? 1 : CW;
  endfunction

  function buf_word_t word(int unsigned k);
    return poison ? '0 : ctx_word(id, k);
  endfunction
endclass
