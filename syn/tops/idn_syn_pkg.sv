// idn_syn_pkg: configuration and struct types of the unit synthesis tops.
// Function: holds the configuration selected by the IDN_CFG define (IDN_CFG_DATACENTER when
//   undefined) and declares its struct types with IDN_TYPEDEFS at package level, so that
//   the unit tops of syn/tops can use them on their ports.
// Latency, handshakes: none (declarations only).
`include "idn_typedefs.svh"
`ifndef IDN_CFG
`define IDN_CFG IDN_CFG_DATACENTER
`endif

package idn_syn_pkg;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

endpackage
