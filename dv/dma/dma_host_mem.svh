// dma_host_mem: sparse host memory of the DMA bench.
// Function: byte-addressed sparse array; bytes never written read as a fixed function of the
//   address. A set of 64-byte units answers with an AXI error (read beats with err, write
//   requests with an err response).
class dma_host_mem;
  byte unsigned    mem[longint unsigned];
  bit              err_unit[longint unsigned];
  longint unsigned salt;

  function new();
    salt = {$urandom(), $urandom()};
  endfunction

  // Host data: a hash of the address, so program sources need no storage.
  function byte unsigned rd(longint unsigned a);
    longint unsigned x;
    if (mem.exists(a)) return mem[a];
    x = (a ^ salt) * 64'h9E37_79B9_7F4A_7C15;
    return x[63:56] ^ x[36:29];
  endfunction

  function void wr(longint unsigned a, byte unsigned b);
    mem[a] = b;
  endfunction

  function bit is_err(longint unsigned a);
    return err_unit.exists(a / UNIT);
  endfunction

  function void set_err(longint unsigned a);
    err_unit[a/UNIT] = 1'b1;
  endfunction

  function buf_word_t rd_word(longint unsigned a);
    buf_word_t w;
    for (int b = 0; b < WB; b++) w[b*8+:8] = rd(a + b);
    return w;
  endfunction

  function void clear();
    mem.delete();
    err_unit.delete();
  endfunction
endclass
