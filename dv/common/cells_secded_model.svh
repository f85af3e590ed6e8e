// cells_secded_model: reference model of the SECDED code (protection chapter, code).
// Function: builds the parity-check matrix of a codeword of k data bits from the code's
//   definition: r check bits, the smallest r with at least k odd-weight columns of weight
//   three or more; data bit j takes, among the unused columns of the smallest odd weight
//   that has any left, the one with the smallest sum of the row weights so far over its set
//   rows (a tie to the smallest value); check bit i is the unit column i. Encodes (check =
//   XOR of the columns of the set data bits) and decodes (syndrome; zero: clean; equal to
//   a data column: that bit corrected; a unit vector: a check bit, corrected; otherwise
//   uncorrectable). Written from the definition, not from the cells.
class cells_secded_model;
  int unsigned k;
  int unsigned r;
  int unsigned col  [$];  // data columns, col[j] for data bit j
  int unsigned row_w[$];  // ones per row over the data columns

  function new(int unsigned k);
    this.k = k;
    r = 2;
    while (candidates(r) < k) r++;
    build();
  endfunction

  static function int unsigned ones(int unsigned v);
    int unsigned n = 0;
    while (v != 0) begin
      n += v & 1;
      v >>= 1;
    end
    return n;
  endfunction

  // Odd-weight values of weight three or more in rr bits.
  static function int unsigned candidates(int unsigned rr);
    int unsigned n = 0;
    for (int unsigned v = 0; v < (1 << rr); v++) begin
      if ((ones(v) >= 3) && (ones(v) % 2 == 1)) n++;
    end
    return n;
  endfunction

  function int unsigned cost(int unsigned v);
    int unsigned s = 0;
    for (int unsigned i = 0; i < r; i++) begin
      if (v[i]) s += row_w[i];
    end
    return s;
  endfunction

  function void build();
    int unsigned pool [$];  // unused columns of weight w, ascending
    int unsigned w;
    int unsigned pick;
    col.delete();
    row_w.delete();
    for (int unsigned i = 0; i < r; i++) row_w.push_back(0);
    w = 1;
    for (int unsigned j = 0; j < k; j++) begin
      while (pool.size() == 0) begin
        w += 2;
        for (int unsigned v = 0; v < (1 << r); v++) begin
          if (ones(v) == w) pool.push_back(v);
        end
      end
      pick = 0;
      for (int unsigned p = 1; p < pool.size(); p++) begin
        if (cost(pool[p]) < cost(pool[pick])) pick = p;
      end
      col.push_back(pool[pick]);
      for (int unsigned i = 0; i < r; i++) begin
        if (pool[pick][i]) row_w[i]++;
      end
      pool.delete(pick);
    end
  endfunction

  function bit [15:0] encode(bit [127:0] d);
    bit [15:0] s = '0;
    for (int unsigned j = 0; j < k; j++) begin
      if (d[j]) s ^= 16'(col[j]);
    end
    return s;
  endfunction

  function void decode(input bit [127:0] d, input bit [15:0] c, output bit [127:0] q,
                       output bit sec, output bit ded, output bit [15:0] syn);
    syn = encode(d) ^ c;
    q   = d;
    sec = 1'b0;
    ded = 1'b0;
    if (syn == 0) return;
    for (int unsigned j = 0; j < k; j++) begin
      if (16'(col[j]) == syn) begin
        q[j] = ~q[j];
        sec  = 1'b1;
        return;
      end
    end
    if (ones(32'(syn)) == 1) begin
      sec = 1'b1;
      return;
    end
    ded = 1'b1;
  endfunction

  // Definition checks of the matrix: distinct, odd weight of three or more, rows within one
  // of each other. Returns an empty string when they hold.
  function string self_check();
    for (int unsigned j = 0; j < k; j++) begin
      if ((ones(col[j]) < 3) || (ones(col[j]) % 2 == 0)) begin
        return $sformatf("column %0d = %0h not of odd weight >= 3", j, col[j]);
      end
      for (int unsigned m = 0; m < j; m++) begin
        if (col[m] == col[j]) return $sformatf("columns %0d and %0d equal", m, j);
      end
    end
    if (max_row() - min_row() > 1) begin
      return $sformatf("row weights %0d to %0d differ by more than one", min_row(), max_row());
    end
    return "";
  endfunction

  function int unsigned max_row();
    int unsigned m = 0;
    foreach (row_w[i]) if (row_w[i] > m) m = row_w[i];
    return m;
  endfunction

  function int unsigned min_row();
    int unsigned m = '1;
    foreach (row_w[i]) if (row_w[i] < m) m = row_w[i];
    return m;
  endfunction

  // Levels of two-input XOR of the widest syndrome bit: its data bits and its check bit.
  function int unsigned syn_depth();
    return $clog2(max_row() + 1);
  endfunction
endclass
