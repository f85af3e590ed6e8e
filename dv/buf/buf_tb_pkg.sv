// buf_tb_pkg: types and classes of the buffer manager testbench.
// Function: declares the configuration-dependent types from the IDN_CFG define and
//   includes the testbench classes (scoreboard, reservation agent, client agent, test).
// Latency, handshakes: none.
`include "idn_typedefs.svh"

package buf_tb_pkg;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned N_CLI = CFG.NUM_CH + CFG.NUM_LANES + 3;
  localparam int unsigned N_NXT = CFG.NUM_CH + 1;
  localparam int unsigned N_FREE = CFG.NUM_CH + 2;
  localparam int unsigned N_SLOTS = CFG.BUF_SECTORS;
  localparam int unsigned SLOT_WORDS = idn_pkg::idn_slot_words(CFG);
  localparam int unsigned RD_LAT = 3;  // client read latency after the grant
  localparam int unsigned NXT_LAT = 2;  // lookup latency after the grant
  localparam int unsigned MAX_RES = 32;  // largest reservation (two-plane page)
  // Largest read reservation of the configuration: the program quota in force never takes
  // more than N_SLOTS - MAX_RD slots (specification: slot allocator, reservations).
  localparam int unsigned MAX_RD = CFG.PLANES * (CFG.PAGE_BYTES / CFG.SECTOR_BYTES);
  localparam int unsigned LIVE_CYCLES = 12;

  `include "buf_sb.svh"
  `include "buf_res_agent.svh"
  `include "buf_cli_agent.svh"
  `include "buf_test.svh"

endpackage
