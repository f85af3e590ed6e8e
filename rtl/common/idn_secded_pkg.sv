// idn_secded_pkg: the Hsiao SECDED code of idn_secded_enc and idn_secded_dec.
// Function: elaboration-time functions only. idn_secded_r gives the check bits of a
//   codeword of k data bits; idn_secded_h builds the data columns of the parity-check
//   matrix (the check-bit columns are the unit vectors). Both cells call idn_secded_h with
//   the same arguments, so encoder and decoder always agree on the code.
// Construction (the protection chapter, code): data bit j takes the unused column of the
//   smallest odd weight (3, 5, ...) that still has unused columns and, among those, the one
//   whose set rows have the smallest sum of the row weights so far; a tie goes to the
//   smallest column value. All columns are distinct, non-zero and of odd weight, so a
//   single error gives an odd-weight syndrome equal to its column and a double error a
//   non-zero even-weight syndrome. Codewords stop at 64 data bits: the synthesis front end's
//   limit on constant-function steps is exceeded by the construction for 128.
// Latency, handshakes: none (constant functions).
package idn_secded_pkg;

  localparam int unsigned IDN_SECDED_MIN_K = 8;  // smallest codeword data width
  localparam int unsigned IDN_SECDED_MAX_K = 64;  // largest codeword data width
  localparam int unsigned IDN_SECDED_MAX_R = 8;  // check bits of the largest codeword
  localparam int unsigned IDN_SECDED_NCAND = 1 << IDN_SECDED_MAX_R;  // column values

  typedef logic [IDN_SECDED_MAX_R-1:0] idn_secded_col_t;
  typedef idn_secded_col_t [IDN_SECDED_MAX_K-1:0] idn_secded_h_t;
  typedef logic [IDN_SECDED_MAX_K-1:0] idn_secded_row_t;
  typedef idn_secded_row_t [IDN_SECDED_MAX_R-1:0] idn_secded_rows_t;

  // Odd-weight columns of weight 3 or more in r rows: 2^(r-1) - r. The smallest r with at
  // least k of them.
  function automatic int unsigned idn_secded_r(int unsigned k);
    int unsigned r;
    r = 3;
    while (((1 << (r - 1)) - r) < k) begin
      r++;
    end
    return r;
  endfunction

  function automatic int unsigned idn_secded_weight(int unsigned v);
    int unsigned n;
    n = 0;
    for (int unsigned b = 0; b < IDN_SECDED_MAX_R; b++) begin
      n += (v >> b) & 1;
    end
    return n;
  endfunction

  // Data columns of the parity-check matrix for k data bits and r check bits: entry j is
  // the column of data bit j (rows r and above zero).
  function automatic idn_secded_h_t idn_secded_h(int unsigned k, int unsigned r);
    idn_secded_h_t                        h;
    logic          [IDN_SECDED_NCAND-1:0] used;
    int unsigned                          row_w     [IDN_SECDED_MAX_R];
    int unsigned                          w;
    int unsigned                          best;
    int unsigned                          best_cost;
    int unsigned                          cost;
    bit                                   found;
    h    = '0;
    used = '0;
    w    = 3;
    for (int unsigned i = 0; i < IDN_SECDED_MAX_R; i++) begin
      row_w[i] = 0;
    end
    for (int unsigned j = 0; j < k; j++) begin
      found = 1'b0;
      while (!found && (w <= r)) begin
        best      = 0;
        best_cost = '1;
        for (int unsigned v = 0; v < (1 << r); v++) begin
          if (!used[v] && (idn_secded_weight(v) == w)) begin
            cost = 0;
            for (int unsigned i = 0; i < r; i++) begin
              cost += ((v >> i) & 1) * row_w[i];
            end
            if (!found || (cost < best_cost)) begin
              best      = v;
              best_cost = cost;
              found     = 1'b1;
            end
          end
        end
        // No unused column of this weight is left: go to the next odd weight.
        if (!found) begin
          w += 2;
        end
      end
      used[best] = 1'b1;
      h[j]       = IDN_SECDED_MAX_R'(best);
      for (int unsigned i = 0; i < r; i++) begin
        row_w[i] += (best >> i) & 1;
      end
    end
    return h;
  endfunction

  // The same matrix by rows: bit j of row i is row i of data column j. The cells XOR the
  // data bits under each row mask, which keeps their loops to codewords x rows (the
  // synthesis front end limits the unrolled iterations of a block).
  function automatic idn_secded_rows_t idn_secded_rows(int unsigned k, int unsigned r);
    idn_secded_h_t    h;
    idn_secded_rows_t rows;
    h    = idn_secded_h(k, r);
    rows = '0;
    for (int unsigned j = 0; j < k; j++) begin
      for (int unsigned i = 0; i < r; i++) begin
        rows[i][j] = h[j][i];
      end
    end
    return rows;
  endfunction

endpackage
