// xor_tb_pkg: types and classes of the XOR engine testbench.
// Function: declares the configuration-dependent types from the IDN_CFG define, the sizes
//   of the specification (contexts, sectors, words) and includes the testbench classes
//   (scoreboard, reference model, stream driver, read-out sink, tests).
// Latency, handshakes: none.
`include "idn_typedefs.svh"

package xor_tb_pkg;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned NCTX = idn_pkg::idn_xor_ctxs(CFG);
  localparam int unsigned N_STR = 2;
  localparam int unsigned SECTS = CFG.PLANES * idn_pkg::idn_spp(CFG);
  localparam int unsigned DWORDS = idn_pkg::idn_data_words(CFG);
  localparam int unsigned CW = SECTS * DWORDS;  // words per context
  localparam int unsigned DW = CFG.AXI_DW;
  // Specification figures: a clear takes CW / 2 cycles (two banks); the sweep starts after
  // the pipeline drains (at most four cycles).
  localparam int unsigned CLEAR_CYCLES = CW / 2;
  localparam int unsigned SWEEP_START_MAX = 6;

  typedef struct {
    int unsigned ctx;
    int unsigned sect;
    int unsigned word;
    bit          last;
    buf_word_t   data;
  } xor_item_t;

  function automatic buf_word_t rand_word();
    buf_word_t w;
    for (int i = 0; i < DW / 32; i++) w[i*32+:32] = $urandom();
    return w;
  endfunction

  `include "xor_sb.svh"
  `include "xor_model.svh"
  `include "xor_stream.svh"
  `include "xor_ro_sink.svh"
  `include "xor_test.svh"

endpackage
