// idn_secded_props: formal wrapper of idn_secded_enc and idn_secded_dec.
// Function: a free data word is encoded, zero, one or two bits of the codewords (data or
//   check bits, at free positions) are inverted and the result is decoded. One-expression
//   assertions, for every word and every error position: per codeword, no error gives the
//   word back with no flag; one error gives the word back with only the corrected flag
//   (sec_o); two errors in the codeword give only the uncorrectable flag (ded_o) and the
//   stored data unchanged; the encoder's check bits have the parity of their data bits.
//   With PIPE = 1 the inputs of the previous cycle are kept in registers and compared with
//   the staged outputs.
// Latency, handshakes: none (verification only).
module idn_secded_props #(
    parameter int unsigned DATA_W    = 16,
    parameter int unsigned CW_DATA_W = 16,
    parameter int unsigned PIPE      = 0
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        valid_i,
    input logic [          DATA_W-1:0] data_i,
    input logic [                 1:0] nerr_i,   // errors to inject: 0, 1 or 2
    input logic [$clog2(DATA_W*2)-1:0] pos0_i,   // error positions in the whole word
    input logic [$clog2(DATA_W*2)-1:0] pos1_i
);

  localparam int unsigned K = (DATA_W < CW_DATA_W) ? DATA_W : CW_DATA_W;
  localparam int unsigned NCW = DATA_W / K;
  localparam int unsigned R = idn_secded_pkg::idn_secded_r(K);
  localparam int unsigned CHK_W = NCW * R;
  localparam int unsigned EW = DATA_W + CHK_W;  // data bits, then check bits
  localparam int unsigned POS_W = $clog2(DATA_W * 2);

  logic [ CHK_W-1:0] check;
  logic [    EW-1:0] err;
  logic              dec_valid;
  logic [DATA_W-1:0] dec_data;
  logic [   NCW-1:0] sec;
  logic [   NCW-1:0] ded;
  logic [ CHK_W-1:0] syndrome;

  idn_secded_enc #(
      .DATA_W   (DATA_W),
      .CW_DATA_W(CW_DATA_W)
  ) u_enc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_i),
      .check_o(check)
  );

  // The error vector: one or two distinct positions below EW.
  always @(*) begin
    err = '0;
    if (nerr_i >= 2'd1) err[pos0_i] = 1'b1;
    if (nerr_i == 2'd2) err[pos1_i] = 1'b1;
  end

  idn_secded_dec #(
      .DATA_W   (DATA_W),
      .CW_DATA_W(CW_DATA_W),
      .PIPE     (PIPE)
  ) u_dec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .data_i    (data_i ^ err[DATA_W-1:0]),
      .check_i   (check ^ err[EW-1:DATA_W]),
      .valid_o   (dec_valid),
      .data_o    (dec_data),
      .sec_o     (sec),
      .ded_o     (ded),
      .syndrome_o(syndrome)
  );

  // The staged decoder starts in reset; the combinational form has no state at all.
  if (PIPE == 1) begin : g_init
    logic init_q = 1'b1;
    always @(posedge clk_i) init_q <= 1'b0;
    always @(*) begin
      if (init_q) assume (!rst_ni);
    end
  end

  always @(*) begin
    assume (nerr_i <= 2'd2);
    assume ((nerr_i == 2'd0) || (32'(pos0_i) < EW));
    assume ((nerr_i < 2'd2) || ((32'(pos1_i) < EW) && (pos1_i != pos0_i)));
  end

  // The word as the decoder's outputs show it: this cycle's (PIPE = 0) or the previous
  // cycle's (PIPE = 1).
  logic [DATA_W-1:0] word;
  logic [   EW-1:0] word_err;

  if (PIPE == 1) begin : g_pipe
    logic [DATA_W-1:0] word_q;
    logic [   EW-1:0] err_q;
    always @(posedge clk_i) begin
      word_q <= data_i;
      err_q  <= err;
    end
    assign word     = word_q;
    assign word_err = err_q;
  end else begin : g_comb
    assign word     = data_i;
    assign word_err = err;
  end

  for (genvar c = 0; c < NCW; c++) begin : g_cw
    logic [K-1:0] d_err;
    logic [R-1:0] c_err;
    logic [  1:0] n;

    assign d_err = word_err[c*K+:K];
    assign c_err = word_err[DATA_W+c*R+:R];
    // Errors in this codeword (at most two in the whole word).
    assign n     = 2'($countones({d_err, c_err}));

    always @(posedge clk_i) begin
      if (rst_ni) begin
        // No error: the word, no flag
        assert (!dec_valid || (n != 2'd0) ||
                (!sec[c] && !ded[c] && (dec_data[c*K+:K] == word[c*K+:K])));
        // One error: corrected
        assert (!dec_valid || (n != 2'd1) ||
                (sec[c] && !ded[c] && (dec_data[c*K+:K] == word[c*K+:K])));
        // Two errors: detected, the stored data passed on
        assert (!dec_valid || (n != 2'd2) ||
                (!sec[c] && ded[c] && (dec_data[c*K+:K] == (word[c*K+:K] ^ d_err))));
        // Odd columns: the check bits' parity is the data bits' parity
        assert ((^check[c*R+:R]) == (^data_i[c*K+:K]));
      end
    end
  end

  // The flags and the syndrome carry the same information: zero syndrome, no flag.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!dec_valid || (syndrome != '0) || ((sec == '0) && (ded == '0)));
    end
  end

endmodule
