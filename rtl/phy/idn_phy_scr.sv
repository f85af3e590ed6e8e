// idn_phy_scr: scrambler keystream of one PHY cycle.
// Function: from the state of the Fibonacci LFSR x^32 + x^22 + x^2 + x + 1 (out = s[31],
//   s <= {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]}), gives the keystream bytes of BEATS
//   consecutive area bytes (byte j XORs area byte j of the cycle, bit 7 first in time) and
//   the state BEATS bytes later. Each output bit is the XOR of a constant set of state bits
//   (flattened step matrices computed at elaboration), so the depth does not grow with the
//   number of steps.
// Latency: combinational.
// Handshakes: none.
module idn_phy_scr #(
    parameter int unsigned BEATS = 4
) (
    input  logic [     31:0]      state_i,
    output logic [BEATS-1:0][7:0] ks_o,
    output logic [     31:0]      next_o
);

  import idn_chan_pkg::*;

  // Keystream byte j is the top byte of the state 8j steps later.
  for (genvar j = 0; j < BEATS; j++) begin : g_ks
    localparam idn_chan_scr_mat_t MJ = idn_chan_scr_pow(8 * j);
    for (genvar b = 0; b < 8; b++) begin : g_bit
      assign ks_o[j][b] = ^(MJ[24+b] & state_i);
    end
  end

  localparam idn_chan_scr_mat_t MN = idn_chan_scr_pow(8 * BEATS);
  assign next_o = idn_chan_scr_apply(MN, state_i);

endmodule
