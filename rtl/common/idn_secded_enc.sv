// idn_secded_enc: Hsiao SECDED encoder (single error correcting, double error detecting).
// Function: splits data_i into NCW codewords of K = min(CW_DATA_W, DATA_W) data bits each
//   (codeword c holds data bits c*K .. c*K+K-1) and gives each its R check bits, the parity
//   of the data bits of each row of the parity-check matrix (idn_secded_pkg); check_o
//   holds codeword c's check bits at c*R .. c*R+R-1. The data is not changed (systematic
//   code). Combinational; clk_i and rst_ni clock only the assertion (unused in synthesis).
// Latency: 0 cycles; depth of the widest row's XOR tree (for 64 + 8, 26 data bits: five
//   levels of two-input XOR). Handshakes: none.
module idn_secded_enc #(
    parameter  int unsigned DATA_W    = 64,
    parameter  int unsigned CW_DATA_W = 64,
    localparam int unsigned K         = (DATA_W < CW_DATA_W) ? DATA_W : CW_DATA_W,
    localparam int unsigned NCW       = (K > 0) ? DATA_W / K : 1,
    localparam int unsigned R         = idn_secded_pkg::idn_secded_r(K)
) (
    input  logic              clk_i,   // assertions only
    input  logic              rst_ni,  // assertions only
    // Data word and its check bits
    input  logic [DATA_W-1:0] data_i,
    output logic [ NCW*R-1:0] check_o
);

  localparam idn_secded_pkg::idn_secded_rows_t ROWS = idn_secded_pkg::idn_secded_rows(K, R);

  if ((DATA_W < 8) || (DATA_W > 512)) begin : g_check_data_w
    $fatal(1, "idn_secded_enc: DATA_W must be 8 to 512");
  end
  if ((CW_DATA_W < idn_secded_pkg::IDN_SECDED_MIN_K) ||
      (CW_DATA_W > idn_secded_pkg::IDN_SECDED_MAX_K)) begin : g_check_cw_w
    $fatal(1, "idn_secded_enc: CW_DATA_W must be 8 to 64");
  end
  if ((DATA_W % K) != 0) begin : g_check_split
    $fatal(1, "idn_secded_enc: DATA_W must be a multiple of CW_DATA_W");
  end

  always_comb begin
    check_o = '0;
    for (int unsigned c = 0; c < NCW; c++) begin
      for (int unsigned i = 0; i < R; i++) begin
        check_o[c*R+i] = ^(data_i[c*K+:K] & ROWS[i][K-1:0]);
      end
    end
  end

`ifndef SYNTHESIS
  // Every column has odd weight, so each data bit enters an odd number of check bits: the
  // parity of a codeword's check bits is the parity of its data bits.
  for (genvar c = 0; c < NCW; c++) begin : g_assert
    a_check_parity :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ^check_o[c*R+:R] == ^data_i[c*K+:K])
    else $error("idn_secded_enc: codeword %0d check parity differs from data parity", c);
  end
`endif

endmodule
