// rec_tb_pkg: types and classes of the recovery engine unit bench.
// Function: the configuration from the IDN_CFG define and the bench classes: rec_env (port
//   models: the scheduler's events, the codec's results and the DMA's events as queued
//   valid/ready sources; the command snoop and abort pulses; monitors of deliveries, frees,
//   retry requests and completions with ready back-pressure), rec_test (directed tests) and
//   its extensions rec_test_cbits and rec_test_cb (copyback).
// Latency, handshakes: none.
package rec_tb_pkg;

  import idn_pkg::*;

  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  localparam int unsigned SPP = idn_spp(CFG);

  // One transfer seen on an output port, with its cycle.
  class rec_xfer #(
      type T = logic
  );
    T                d;
    longint unsigned cyc;
    function new(T d, longint unsigned cyc);
      this.d   = d;
      this.cyc = cyc;
    endfunction
  endclass

  `include "rec_env.svh"
  `include "rec_test.svh"
  `include "rec_test_cbits.svh"
  `include "rec_test_cb.svh"

endpackage
