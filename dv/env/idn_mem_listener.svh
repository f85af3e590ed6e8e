// idn_mem_listener: observer of the AXI memory model. The model calls these hooks for
// every address handshake, every completed write burst (data stored) and every response.
// Cycles are host cycles of the model.
virtual class idn_mem_listener;
  pure virtual function void on_aw(longint addr, int unsigned bytes, longint cyc);
  pure virtual function void on_wdata(longint addr, int unsigned bytes, longint wlo, longint whi,
                                      logic [1:0] resp, longint aw_cyc, longint cyc);
  pure virtual function void on_b(longint addr, int unsigned bytes, logic [1:0] resp,
                                  longint aw_cyc, longint cyc);
  pure virtual function void on_ar(longint addr, int unsigned bytes, logic [1:0] resp, longint cyc);
endclass
