// idn_nand_pkg: NAND-side verification models of one channel, shared by the channel and the
// top-level environments: the error log, the reference scrambler, the die model and the PHY
// model (one class per included file). The configuration comes from the IDN_CFG define, as
// in every testbench; the package declares the configuration-dependent types once.
// Time unit: the simulator default (1 ps); the core clock period is CLK_PERIOD.
`include "idn_typedefs.svh"

package idn_nand_pkg;
  import idn_pkg::*;

  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned NB = CFG.PHY_BEATS;
  localparam int unsigned ND = CFG.DIES_PER_CH;
  localparam int unsigned SPP = idn_spp(CFG);
  // The die's page with its spare area holds SPP * A(T_MAX) bytes plus 64 spare bytes.
  localparam int unsigned PAGE_SIZE = SPP * idn_area_bytes(CFG, CFG.T_MAX) + 64;
  localparam int unsigned CLK_PERIOD = 2500;  // 400 MHz in ps
  localparam int unsigned CLK_HALF_PERIOD = CLK_PERIOD / 2;

  `include "idn_nand_log.svh"
  `include "idn_scrambler.svh"
  `include "idn_nand_page.svh"
  `include "idn_nand_flip.svh"
  `include "idn_nand_die.svh"
  `include "idn_nand_phy.svh"
endpackage
