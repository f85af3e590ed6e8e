// idn_secded_dec: Hsiao SECDED decoder for the codewords of idn_secded_enc.
// Function: for each of the NCW codewords (K data bits, R check bits, the layout of
//   idn_secded_enc) computes the syndrome, the stored check bits XOR the check bits of the
//   stored data. A zero syndrome: no error. An odd-weight syndrome equal to a data bit's
//   column: that bit is inverted in data_o and sec_o is set; equal to a unit vector: a check
//   bit was wrong, data_o is the stored data and sec_o is set. Any other non-zero syndrome
//   (even weight: two errors; odd weight matching no column: three or more) sets ded_o and
//   data_o is the stored data. sec_o and ded_o are per codeword; syndrome_o is per codeword
//   at c*R .. c*R+R-1.
// Latency: PIPE = 0: combinational, valid_o is valid_i. PIPE = 1: one cycle; the stage
//   register holds the data and the syndrome (syndrome XOR trees before it, column match,
//   correction and flags after it). For 64 + 8: syndrome five levels of two-input XOR;
//   match an 8-input AND (three levels), correction one XOR; sec_o an OR of the 72 matches
//   (seven levels after them), ded_o a non-zero syndrome without sec_o.
// Handshakes: valid_i qualifies the input word (no back-pressure); valid_o qualifies the
//   outputs and the flags.
module idn_secded_dec #(
    parameter  int unsigned DATA_W    = 64,
    parameter  int unsigned CW_DATA_W = 64,
    parameter  int unsigned PIPE      = 0,
    localparam int unsigned K         = (DATA_W < CW_DATA_W) ? DATA_W : CW_DATA_W,
    localparam int unsigned NCW       = (K > 0) ? DATA_W / K : 1,
    localparam int unsigned R         = idn_secded_pkg::idn_secded_r(K)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Stored word
    input  logic              valid_i,
    input  logic [DATA_W-1:0] data_i,
    input  logic [ NCW*R-1:0] check_i,
    // Decoded word
    output logic              valid_o,
    output logic [DATA_W-1:0] data_o,
    output logic [   NCW-1:0] sec_o,      // single error corrected (data or check bit)
    output logic [   NCW-1:0] ded_o,      // uncorrectable: two or more errors detected
    output logic [ NCW*R-1:0] syndrome_o
);

  localparam idn_secded_pkg::idn_secded_h_t H = idn_secded_pkg::idn_secded_h(K, R);
  localparam idn_secded_pkg::idn_secded_rows_t ROWS = idn_secded_pkg::idn_secded_rows(K, R);

  if ((DATA_W < 8) || (DATA_W > 512)) begin : g_check_data_w
    $fatal(1, "idn_secded_dec: DATA_W must be 8 to 512");
  end
  if ((CW_DATA_W < idn_secded_pkg::IDN_SECDED_MIN_K) ||
      (CW_DATA_W > idn_secded_pkg::IDN_SECDED_MAX_K)) begin : g_check_cw_w
    $fatal(1, "idn_secded_dec: CW_DATA_W must be 8 to 64");
  end
  if ((DATA_W % K) != 0) begin : g_check_split
    $fatal(1, "idn_secded_dec: DATA_W must be a multiple of CW_DATA_W");
  end
  if (PIPE > 1) begin : g_check_pipe
    $fatal(1, "idn_secded_dec: PIPE must be 0 or 1");
  end

  // Stage 1: syndromes of the stored word.
  logic [NCW*R-1:0] syn_d;

  always_comb begin
    for (int unsigned c = 0; c < NCW; c++) begin
      for (int unsigned i = 0; i < R; i++) begin
        syn_d[c*R+i] = check_i[c*R+i] ^ (^(data_i[c*K+:K] & ROWS[i][K-1:0]));
      end
    end
  end

  // Optional stage register between the syndrome trees and the correction.
  logic              valid_s;
  logic [DATA_W-1:0] data_s;
  logic [ NCW*R-1:0] syn_s;

  if (PIPE == 1) begin : g_pipe
    logic              valid_q;
    logic [DATA_W-1:0] data_q;
    logic [ NCW*R-1:0] syn_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_i;
      end
    end

    // Datapath: loaded only with a valid word.
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        data_q <= data_i;
        syn_q  <= syn_d;
      end
    end

    assign valid_s = valid_q;
    assign data_s  = data_q;
    assign syn_s   = syn_q;
  end else begin : g_comb
    assign valid_s = valid_i;
    assign data_s  = data_i;
    assign syn_s   = syn_d;
  end

  // Stage 2: column match, correction and flags.
  logic [DATA_W-1:0] flip;
  logic [   NCW-1:0] chk_hit;

  always_comb begin
    flip    = '0;
    chk_hit = '0;
    for (int unsigned c = 0; c < NCW; c++) begin
      for (int unsigned j = 0; j < K; j++) begin
        flip[c*K+j] = (syn_s[c*R+:R] == H[j][R-1:0]);
      end
      for (int unsigned i = 0; i < R; i++) begin
        chk_hit[c] |= (syn_s[c*R+:R] == R'(1) << i);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NCW; c++) begin
      sec_o[c] = (|flip[c*K+:K]) || chk_hit[c];
      ded_o[c] = (syn_s[c*R+:R] != '0) && !sec_o[c];
    end
  end

  assign valid_o    = valid_s;
  assign data_o     = data_s ^ flip;
  assign syndrome_o = syn_s;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NCW; c++) begin : g_assert
    // A word is either clean, corrected or uncorrectable.
    a_one_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !(sec_o[c] && ded_o[c]));
    // A zero syndrome raises no flag and leaves the data as stored.
    a_zero_syn_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_o && (syndrome_o[c*R+:R] == '0)) |->
        (!sec_o[c] && !ded_o[c] && (data_o[c*K+:K] == data_s[c*K+:K])));
    // A correction inverts at most one data bit; an uncorrectable word is passed unchanged.
    a_sec_one_bit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_o && sec_o[c]) |-> ($countones(
        data_o[c*K+:K] ^ data_s[c*K+:K]
    ) <= 1));
    a_ded_unchanged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_o && ded_o[c]) |-> (data_o[c*K+:K] == data_s[c*K+:K]));
    // Odd columns: a single error has an odd syndrome, so a non-zero even syndrome (two
    // errors) is never taken for a correctable one.
    a_even_syn_ded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_o && (syndrome_o[c*R+:R] != '0) && !(^syndrome_o[c*R+:R])) |-> ded_o[c]);
  end
`endif

endmodule
