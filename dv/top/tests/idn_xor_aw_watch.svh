// idn_xor_aw_watch: an AXI memory listener for the XOR abort tests. Counts the write address
// handshakes that fall in one command's host buffer (its scatter list) and keeps the host
// cycle of the first one, so a test can abort an XOR read-out once its data has started to
// move to host memory.
class idn_xor_aw_watch extends idn_mem_listener;
  longint lo[$];  // buffer runs of the watched command: [lo, hi) byte addresses
  longint hi[$];
  int unsigned n_aw;  // write address handshakes in the buffer
  longint n_bytes;  // bytes those writes cover
  longint first_cyc = -1;

  // Watch the host buffer of c (none watched after an empty scatter list).
  function void watch(idn_cmd c);
    lo.delete();
    hi.delete();
    foreach (c.seg[j]) begin
      lo.push_back(c.seg[j].addr);
      hi.push_back(c.seg[j].addr + 64 * c.seg[j].len);
    end
    n_aw = 0;
    n_bytes = 0;
    first_cyc = -1;
  endfunction

  virtual function void on_ar(longint addr, int unsigned bytes, logic [1:0] resp, longint cyc);
  endfunction

  virtual function void on_aw(longint addr, int unsigned bytes, longint cyc);
    foreach (lo[j])
    if (addr < hi[j] && addr + bytes > lo[j]) begin
      n_aw++;
      n_bytes += bytes;
      if (first_cyc < 0) first_cyc = cyc;
      return;
    end
  endfunction

  virtual function void on_wdata(longint addr, int unsigned bytes, longint wlo, longint whi,
                                 logic [1:0] resp, longint aw_cyc, longint cyc);
  endfunction

  virtual function void on_b(longint addr, int unsigned bytes, logic [1:0] resp, longint aw_cyc,
                             longint cyc);
  endfunction
endclass
