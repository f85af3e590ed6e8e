// idn_xor_ar_watch: an AXI memory listener for the XOR abort test. Counts the read address
// handshakes and requested bytes that fall in one command's host buffer (its scatter list)
// and keeps the host cycle of the first one, so the test can abort a program while its data
// fetch is in flight, and check that a program cut before its fetch read nothing.
class idn_xor_ar_watch extends idn_mem_listener;
  longint lo[$];  // buffer runs of the watched command: [lo, hi) byte addresses
  longint hi[$];
  int unsigned n_ar;  // read address handshakes in the buffer
  longint n_bytes;  // bytes those requests cover
  longint first_cyc = -1;

  // Watch the host buffer of c (none watched after an empty scatter list).
  function void watch(idn_cmd c);
    lo.delete();
    hi.delete();
    foreach (c.seg[j]) begin
      lo.push_back(c.seg[j].addr);
      hi.push_back(c.seg[j].addr + 64 * c.seg[j].len);
    end
    n_ar = 0;
    n_bytes = 0;
    first_cyc = -1;
  endfunction

  virtual function void on_ar(longint addr, int unsigned bytes, logic [1:0] resp, longint cyc);
    foreach (lo[j])
    if (addr < hi[j] && addr + bytes > lo[j]) begin
      n_ar++;
      n_bytes += bytes;
      if (first_cyc < 0) first_cyc = cyc;
      return;
    end
  endfunction

  virtual function void on_aw(longint addr, int unsigned bytes, longint cyc);
  endfunction

  virtual function void on_wdata(longint addr, int unsigned bytes, longint wlo, longint whi,
                                 logic [1:0] resp, longint aw_cyc, longint cyc);
  endfunction

  virtual function void on_b(longint addr, int unsigned bytes, logic [1:0] resp, longint aw_cyc,
                             longint cyc);
  endfunction
endclass
