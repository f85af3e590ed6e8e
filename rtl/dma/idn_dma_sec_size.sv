// idn_dma_sec_size: host-side size of one sector for the DMA issuers.
// Function: an ECC sector moves its S data bytes: S / WB words, S / 64 units of the scatter
//   list and a stride of S / 64 units in the host buffer. A raw sector moves its whole area
//   A(t) = S + 8 + ceil(m * t / 8) bytes: ceil(A / WB) words, the strobes of the last word
//   cut at A(t), and a stride of A(t) rounded up to 64 bytes. The parity size is a constant
//   multiply of the 7-bit t; the roundings are shifts (WB and 64 are powers of two).
// Latency: combinational. Handshakes: none.
module idn_dma_sec_size #(
    parameter  idn_pkg::idn_cfg_t CFG    = idn_pkg::IDN_CFG_DATACENTER,
    parameter  int unsigned       UNIT_W = 10,
    localparam int unsigned       WB     = CFG.AXI_DW / 8
) (
    input  logic                                       raw_i,
    input  idn_pkg::idn_t_t                            t_i,
    output logic            [idn_pkg::IDN_BWORD_W-1:0] words_o,  // words of the sector
    output logic            [              UNIT_W-1:0] units_o,  // 64-byte units covered
    output logic            [                  WB-1:0] tail_o    // strobes of the last word
);

  import idn_pkg::*;

  localparam int unsigned LWB = $clog2(WB);
  localparam int unsigned LUNIT = $clog2(IDN_SEG_UNIT);
  localparam int unsigned S = CFG.SECTOR_BYTES;
  localparam int unsigned AREA_W = 12;  // A(t) below 4 KiB
  localparam int unsigned ECC_WORDS = S / WB;
  localparam int unsigned ECC_UNITS = S / IDN_SEG_UNIT;

  if (idn_area_bytes(CFG, CFG.T_MAX) >= (1 << AREA_W)) begin : g_check_area
    $error("idn_dma_sec_size: sector area does not fit AREA_W");
  end

  logic [AREA_W-1:0] par;
  logic [AREA_W-1:0] area;
  logic [AREA_W-1:0] area_w_up;
  logic [AREA_W-1:0] area_u_up;
  logic [   LWB-1:0] area_lo;

  assign par       = AREA_W'((AREA_W'(CFG.GF_M) * AREA_W'(t_i) + AREA_W'(7)) >> 3);
  assign area      = AREA_W'(S + IDN_META_BYTES) + par;
  assign area_w_up = area + AREA_W'(WB - 1);
  assign area_u_up = area + AREA_W'(IDN_SEG_UNIT - 1);
  assign area_lo   = area[LWB-1:0];

  always_comb begin
    if (raw_i) begin
      words_o = IDN_BWORD_W'(area_w_up >> LWB);
      units_o = UNIT_W'(area_u_up >> LUNIT);
      for (int b = 0; b < WB; b++) begin
        tail_o[b] = (area_lo == '0) || (LWB'(b) < area_lo);
      end
    end else begin
      words_o = IDN_BWORD_W'(ECC_WORDS);
      units_o = UNIT_W'(ECC_UNITS);
      tail_o  = '1;
    end
  end

endmodule
