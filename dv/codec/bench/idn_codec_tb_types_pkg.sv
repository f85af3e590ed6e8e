// idn_codec_tb_types_pkg: configuration and configuration-dependent types of the codec
// bench (the IDN_CFG define selects the configuration), shared by the bench interface and
// the bench classes.
`include "idn_typedefs.svh"

package idn_codec_tb_types_pkg;
  import idn_pkg::*;

  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned NL = CFG.NUM_LANES;
  localparam int unsigned NPORT = CFG.NUM_LANES + 1;  // lanes, then the correction unit
  localparam int unsigned CORR_PORT = CFG.NUM_LANES;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned WB = CFG.AXI_DW / 8;  // bytes per buffer word
  localparam int unsigned SLOT_WORDS = idn_slot_words(CFG);
  localparam int unsigned BUF_RD_LAT = 2;  // buffer read latency after the grant, cycles
  localparam int unsigned CLK_HALF = 5;  // half clock period, time units
endpackage
