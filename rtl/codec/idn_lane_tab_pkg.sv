// idn_lane_tab_pkg: constant tables and per-t geometry of the codec lane.
// Function: holds the generated tables of every shipped (field, lane width) pair (sub-LFSR
//   taps, unrolled IIR matrices, syndrome basis transformers, CRC-32 matrices) and returns
//   the tables of a configuration in containers of the largest shipped size, plus the
//   per-t geometry of the sector area as seen by a lane (words, blocks, shifts). All of it
//   is evaluated at elaboration; a lane looks the geometry up by t at run time.
// Latency, handshakes: none (definitions only).
package idn_lane_tab_pkg;

  `include "idn_lane_tables_m14_p64.svh"
  `include "idn_lane_tables_m13_p16.svh"
  `include "idn_lane_tables_m15_p64.svh"

  // Container sizes: the largest shipped table in each dimension.
  localparam int unsigned LT_NSEC_MAX = 72;
  localparam int unsigned LT_P_MAX = 64;
  localparam int unsigned LT_M_MAX = 15;
  localparam int unsigned LT_G_W = LT_P_MAX * LT_M_MAX;
  localparam int unsigned LT_BT_W = LT_M_MAX * LT_M_MAX;
  localparam int unsigned LT_CRC_W = 32;
  localparam int unsigned LT_DEG_W = 4;

  typedef logic [LT_NSEC_MAX-1:0][LT_DEG_W-1:0] lt_deg_t;
  typedef logic [LT_NSEC_MAX-1:0][LT_M_MAX-1:0] lt_tap_t;
  typedef logic [LT_NSEC_MAX-1:0][LT_P_MAX-1:0] lt_h_t;
  typedef logic [LT_NSEC_MAX-1:0][LT_G_W-1:0] lt_g_t;
  typedef logic [2*LT_NSEC_MAX-1:0][LT_BT_W-1:0] lt_bt_t;
  typedef logic [LT_CRC_W*LT_CRC_W-1:0] lt_crc_s_t;
  typedef logic [LT_CRC_W*LT_P_MAX-1:0] lt_crc_d_t;

  // True when a table exists for the field degree and lane width of the configuration.
  function automatic bit lt_has_table(idn_pkg::idn_cfg_t c);
    return ((c.GF_M == LT_M14_P64_M) && (c.LANE_W == LT_M14_P64_P) &&
            (c.T_MAX <= LT_M14_P64_NSEC)) ||
           ((c.GF_M == LT_M13_P16_M) && (c.LANE_W == LT_M13_P16_P) &&
            (c.T_MAX <= LT_M13_P16_NSEC)) ||
           ((c.GF_M == LT_M15_P64_M) && (c.LANE_W == LT_M15_P64_P) &&
            (c.T_MAX <= LT_M15_P64_NSEC));
  endfunction

  function automatic bit lt_is_m14_p64(idn_pkg::idn_cfg_t c);
    return (c.GF_M == LT_M14_P64_M) && (c.LANE_W == LT_M14_P64_P);
  endfunction

  function automatic bit lt_is_m15_p64(idn_pkg::idn_cfg_t c);
    return (c.GF_M == LT_M15_P64_M) && (c.LANE_W == LT_M15_P64_P);
  endfunction

  // Degree of the minimal polynomial of each section (section i: M_(2i+1)).
  function automatic lt_deg_t lt_sec_deg(idn_pkg::idn_cfg_t c);
    lt_deg_t r;
    for (int i = 0; i < $size(r); i++) r[i] = '0;
    if (lt_is_m14_p64(c)) begin
      for (int i = 0; i < LT_M14_P64_NSEC; i++) r[i] = LT_M14_P64_SEC_DEG[i];
    end else if (lt_is_m15_p64(c)) begin
      for (int i = 0; i < LT_M15_P64_NSEC; i++) r[i] = LT_M15_P64_SEC_DEG[i];
    end else begin
      for (int i = 0; i < LT_M13_P16_NSEC; i++) r[i] = LT_M13_P16_SEC_DEG[i];
    end
    return r;
  endfunction

  // Taps of each section: bit j-1 = coefficient of z^-j.
  function automatic lt_tap_t lt_sec_tap(idn_pkg::idn_cfg_t c);
    lt_tap_t r;
    for (int i = 0; i < $size(r); i++) r[i] = '0;
    if (lt_is_m14_p64(c)) begin
      for (int i = 0; i < LT_M14_P64_NSEC; i++) r[i] = LT_M_MAX'(LT_M14_P64_SEC_TAP[i]);
    end else if (lt_is_m15_p64(c)) begin
      for (int i = 0; i < LT_M15_P64_NSEC; i++) r[i] = LT_M_MAX'(LT_M15_P64_SEC_TAP[i]);
    end else begin
      for (int i = 0; i < LT_M13_P16_NSEC; i++) r[i] = LT_M_MAX'(LT_M13_P16_SEC_TAP[i]);
    end
    return r;
  endfunction

  // Impulse response of each unrolled IIR section over one block.
  function automatic lt_h_t lt_sec_h(idn_pkg::idn_cfg_t c);
    lt_h_t r;
    for (int i = 0; i < $size(r); i++) r[i] = '0;
    if (lt_is_m14_p64(c)) begin
      for (int i = 0; i < LT_M14_P64_NSEC; i++) r[i] = LT_P_MAX'(LT_M14_P64_SEC_H[i]);
    end else if (lt_is_m15_p64(c)) begin
      for (int i = 0; i < LT_M15_P64_NSEC; i++) r[i] = LT_P_MAX'(LT_M15_P64_SEC_H[i]);
    end else begin
      for (int i = 0; i < LT_M13_P16_NSEC; i++) r[i] = LT_P_MAX'(LT_M13_P16_SEC_H[i]);
    end
    return r;
  endfunction

  // State-to-block matrix of each unrolled IIR section: bit r*M + l-1.
  function automatic lt_g_t lt_sec_g(idn_pkg::idn_cfg_t c);
    lt_g_t r;
    for (int i = 0; i < $size(r); i++) r[i] = '0;
    if (lt_is_m14_p64(c)) begin
      for (int i = 0; i < LT_M14_P64_NSEC; i++) r[i] = LT_G_W'(LT_M14_P64_SEC_G[i]);
    end else if (lt_is_m15_p64(c)) begin
      for (int i = 0; i < LT_M15_P64_NSEC; i++) r[i] = LT_G_W'(LT_M15_P64_SEC_G[i]);
    end else begin
      for (int i = 0; i < LT_M13_P16_NSEC; i++) r[i] = LT_G_W'(LT_M13_P16_SEC_G[i]);
    end
    return r;
  endfunction

  // Basis transformer of syndrome S_(j+1) from the final state of its section: bit r*M + l-1.
  function automatic lt_bt_t lt_syn_bt(idn_pkg::idn_cfg_t c);
    lt_bt_t r;
    for (int i = 0; i < $size(r); i++) r[i] = '0;
    if (lt_is_m14_p64(c)) begin
      for (int i = 0; i < 2 * LT_M14_P64_NSEC; i++) r[i] = LT_BT_W'(LT_M14_P64_SYN_BT[i]);
    end else if (lt_is_m15_p64(c)) begin
      for (int i = 0; i < 2 * LT_M15_P64_NSEC; i++) r[i] = LT_BT_W'(LT_M15_P64_SYN_BT[i]);
    end else begin
      for (int i = 0; i < 2 * LT_M13_P16_NSEC; i++) r[i] = LT_BT_W'(LT_M13_P16_SYN_BT[i]);
    end
    return r;
  endfunction

  // CRC-32 matrices: over one block (state part, data part) and over four bytes.
  function automatic lt_crc_s_t lt_crc_fs(idn_pkg::idn_cfg_t c);
    if (lt_is_m14_p64(c)) return LT_M14_P64_CRC_FS[0];
    if (lt_is_m15_p64(c)) return LT_M15_P64_CRC_FS[0];
    return LT_M13_P16_CRC_FS[0];
  endfunction

  function automatic lt_crc_d_t lt_crc_fd(idn_pkg::idn_cfg_t c);
    if (lt_is_m14_p64(c)) return LT_M14_P64_CRC_FD[0];
    if (lt_is_m15_p64(c)) return LT_M15_P64_CRC_FD[0];
    return lt_crc_d_t'(LT_M13_P16_CRC_FD[0]);
  endfunction

  function automatic lt_crc_s_t lt_crc_4s(idn_pkg::idn_cfg_t c);
    if (lt_is_m14_p64(c)) return LT_M14_P64_CRC_4S[0];
    if (lt_is_m15_p64(c)) return LT_M15_P64_CRC_4S[0];
    return LT_M13_P16_CRC_4S[0];
  endfunction

  function automatic lt_crc_s_t lt_crc_4d(idn_pkg::idn_cfg_t c);
    if (lt_is_m14_p64(c)) return LT_M14_P64_CRC_4D[0];
    if (lt_is_m15_p64(c)) return LT_M15_P64_CRC_4D[0];
    return LT_M13_P16_CRC_4D[0];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per-t geometry of the sector area in a lane (constants, looked up by t at run time)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]  dec_words;    // buffer words of the area, ceil(A/WB)
    logic [10:0] dec_units;    // LANE_W-bit units of the area, ceil(A/BB)
    logic [6:0]  dec_sh;       // decode right-alignment: 8z, front pad bits of block 0
    logic [6:0]  enc_sh;       // encode message funnel shift: LANE_W - D, or 0 when D = 0
    logic        enc_flush;    // D > 0: one more message block (the D trailing zeros)
    logic [6:0]  par_sh;       // D: zero bits ahead of the FIR output in the parity field
    logic [6:0]  par_units;    // units of the parity field, ceil(P/BB)
    logic [3:0]  spare_words;  // words written after the data: ceil((8+P)/WB)
  } lt_geom_t;

  typedef lt_geom_t [127:0] lt_geom_tab_t;

  // Degree deficit D(t) = m*t - deg g_t: the sections whose polynomial degree is below m.
  function automatic lt_geom_tab_t lt_geom(idn_pkg::idn_cfg_t c);
    lt_geom_tab_t r;
    lt_deg_t      deg;
    int unsigned  wb;
    int unsigned  bb;
    int unsigned  area;
    int unsigned  pb;
    int unsigned  dsum;
    int unsigned  dfc;
    for (int i = 0; i < $size(r); i++) r[i] = '0;
    deg  = lt_sec_deg(c);
    wb   = c.AXI_DW / 8;
    bb   = c.LANE_W / 8;
    dsum = 0;
    for (int unsigned t = 1; t <= c.T_MAX; t++) begin
      dsum += 32'(deg[t-1]);
      pb               = idn_pkg::idn_parity_bytes(c, t);
      area             = idn_pkg::idn_area_bytes(c, t);
      dfc              = c.GF_M * t - dsum;
      r[t].dec_words   = 8'((area + wb - 1) / wb);
      r[t].dec_units   = 11'((area + bb - 1) / bb);
      r[t].dec_sh      = 7'(8 * ((bb - (area % bb)) % bb));
      r[t].enc_sh      = 7'((dfc == 0) ? 0 : c.LANE_W - dfc);
      r[t].enc_flush   = (dfc != 0);
      r[t].par_sh      = 7'(dfc);
      r[t].par_units   = 7'((pb + bb - 1) / bb);
      r[t].spare_words = 4'((8 + pb + wb - 1) / wb);
    end
    return r;
  endfunction

endpackage
