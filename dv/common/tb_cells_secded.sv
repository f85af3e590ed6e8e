// tb_cells_secded: unit test of idn_secded_enc and idn_secded_dec.
// Function: eight encoder-decoder pairs (data width, codeword data width, decoder stage):
//   64/64 combinational and staged and 32/32 staged, every single-bit error position of the
//   72- or 39-bit codeword (data and check bits) on random words, every double-bit error on
//   some words and a random sample of double-bit errors on others; 8/8 exhaustive (every
//   word, no error, every single and every double error); 16/16, 96/32 and 512/64 random
//   words with zero to four errors per codeword, gaps in valid_i and, staged, a reset in
//   mid-traffic.
//   Expected values come from cells_secded_model, built from the code's definition: the
//   check bits, corrected data, flags and syndromes of every codeword, and against the
//   error-free word: no error is clean, one error is corrected, two are detected and passed
//   unchanged. The same properties as concurrent assertions; a cycle watchdog.
module tb_cells_secded;
  import cells_tb_pkg::*;
  import cells_secded_pkg::*;

  localparam int unsigned NUM_CFG = 8;
  localparam int unsigned WATCHDOG = 400000;  // cycles; the longest pair needs about 26,000

  // Pair g: data width, codeword data width, decoder stage, stimulus mode.
  localparam int unsigned MODE_SWEEP = 0;  // every single error; double errors
  localparam int unsigned MODE_EXHAUST = 1;  // every word, every single and double error
  localparam int unsigned MODE_RANDOM = 2;  // random words and error counts
  localparam int unsigned CFG_DW[NUM_CFG] = '{64, 64, 8, 16, 32, 96, 512, 512};
  localparam int unsigned CFG_CW[NUM_CFG] = '{64, 64, 64, 16, 32, 32, 64, 64};
  localparam int unsigned CFG_PIPE[NUM_CFG] = '{0, 1, 0, 1, 1, 0, 0, 1};
  localparam int unsigned CFG_MODE[NUM_CFG] = '{
      MODE_SWEEP,
      MODE_SWEEP,
      MODE_EXHAUST,
      MODE_RANDOM,
      MODE_SWEEP,
      MODE_RANDOM,
      MODE_RANDOM,
      MODE_RANDOM
  };

  // Check bits per codeword data width, from the protection chapter's table.
  function automatic int unsigned spec_r(int unsigned k);
    case (k)
      8: return 5;
      16: return 6;
      32: return 7;
      64: return 8;
      default: return 0;
    endcase
  endfunction

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  logic [NUM_CFG-1:0] done;

  for (genvar g = 0; g < NUM_CFG; g++) begin : g_cfg
    localparam int unsigned DW = CFG_DW[g];
    localparam int unsigned K = (DW < CFG_CW[g]) ? DW : CFG_CW[g];
    localparam int unsigned NCW = DW / K;
    localparam int unsigned R = spec_r(K);
    localparam int unsigned CWN = K + R;  // bits per codeword
    localparam int unsigned EW = DW + NCW * R;  // error vector: data bits, then check bits
    localparam int unsigned PIPE = CFG_PIPE[g];
    localparam int unsigned MODE = CFG_MODE[g];

    typedef struct {
      logic [DW-1:0]       q;       // model: decoded data
      logic [NCW-1:0]      sec;
      logic [NCW-1:0]      ded;
      logic [NCW*R-1:0]    syn;
      logic [DW-1:0]       d;       // the word before errors
      logic [DW-1:0]       stored;  // the data bits as stored (with errors)
      logic [NCW-1:0][7:0] wt;      // errors per codeword
    } exp_t;

    logic                  rst_n;
    logic [   DW-1:0]      d;
    logic [   EW-1:0]      err;
    logic [NCW*R-1:0]      chk;
    logic                  v_in;
    logic [   DW-1:0]      dat_in;
    logic [NCW*R-1:0]      chk_in;
    logic                  v_out;
    logic [   DW-1:0]      dat_out;
    logic [  NCW-1:0]      sec;
    logic [  NCW-1:0]      ded;
    logic [NCW*R-1:0]      syn;
    logic [  NCW-1:0][7:0] wt;

    assign dat_in = d ^ err[DW-1:0];
    assign chk_in = chk ^ err[EW-1:DW];

    idn_secded_enc #(
        .DATA_W   (DW),
        .CW_DATA_W(CFG_CW[g])
    ) u_enc (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .data_i (d),
        .check_o(chk)
    );

    idn_secded_dec #(
        .DATA_W   (DW),
        .CW_DATA_W(CFG_CW[g]),
        .PIPE     (PIPE)
    ) u_dec (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .valid_i   (v_in),
        .data_i    (dat_in),
        .check_i   (chk_in),
        .valid_o   (v_out),
        .data_o    (dat_out),
        .sec_o     (sec),
        .ded_o     (ded),
        .syndrome_o(syn)
    );

    cells_secded_model m;
    exp_t exp_q[$];
    logic [DW-1:0] last_d;
    bit last_drv;
    int unsigned n_vec;
    int unsigned n_err[5];  // codewords checked per error count (4: four or more)

    // Error vector of position p (0 .. CWN-1: data bits, then check bits) of codeword c.
    function automatic logic [EW-1:0] pos_err(int unsigned c, int unsigned p);
      logic [EW-1:0] e = '0;
      if (p < K) e[c*K+p] = 1'b1;
      else e[DW+c*R+(p-K)] = 1'b1;
      return e;
    endfunction

    function automatic logic [DW-1:0] rand_word();
      logic [DW+31:0] w;
      logic [DW+31:0] mask;
      for (int unsigned b = 0; b < DW; b += 32) begin
        w[b+:32]    = $urandom;
        mask[b+:32] = $urandom & $urandom;
      end
      case ($urandom % 16)
        0: w = '0;
        1: w = '1;
        2: w = w & mask;  // sparse
        default: ;
      endcase
      return w[DW-1:0];
    endfunction

    // Outputs of the word driven at the previous falling edge (both decoder forms: the
    // staged one registered it at the rising edge in between).
    task automatic check_out();
      exp_t e;
      if (last_drv) begin
        for (int unsigned c = 0; c < NCW; c++) begin
          if (16'(chk[c*R+:R]) != m.encode(128'(last_d[c*K+:K]))) begin
            cells_test_ctrl::error($sformatf(
                                   "cfg %0d codeword %0d: check bits %0h, model %0h",
                                   g,
                                   c,
                                   chk[c*R+:R],
                                   m.encode(
                                       128'(last_d[c*K+:K])
                                   )
                                   ));
          end
        end
      end
      if (!v_out) return;
      if (exp_q.size() == 0) begin
        cells_test_ctrl::error($sformatf("cfg %0d: valid_o without a word", g));
        return;
      end
      e = exp_q.pop_front();
      if ((dat_out !== e.q) || (sec !== e.sec) || (ded !== e.ded) || (syn !== e.syn)) begin
        cells_test_ctrl::error($sformatf(
                               "cfg %0d: data %0h sec %0b ded %0b syn %0h, model %0h %0b %0b %0h",
                               g,
                               dat_out,
                               sec,
                               ded,
                               syn,
                               e.q,
                               e.sec,
                               e.ded,
                               e.syn
                               ));
      end
      for (int unsigned c = 0; c < NCW; c++) begin
        logic [K-1:0] want;
        bit want_sec, want_ded;
        n_err[(e.wt[c]>4)?4 : e.wt[c]]++;
        if (e.wt[c] > 2) continue;
        want     = (e.wt[c] == 2) ? e.stored[c*K+:K] : e.d[c*K+:K];
        want_sec = (e.wt[c] == 1);
        want_ded = (e.wt[c] == 2);
        if ((dat_out[c*K+:K] !== want) || (sec[c] !== want_sec) || (ded[c] !== want_ded)) begin
          cells_test_ctrl::error($sformatf(
                                 "cfg %0d codeword %0d, %0d errors: data %0h sec %0b ded %0b",
                                 g,
                                 c,
                                 e.wt[c],
                                 dat_out[c*K+:K],
                                 sec[c],
                                 ded[c]
                                 ));
        end
      end
    endtask

    // At a falling edge: check the previous word, then drive the next one.
    task automatic put(logic [DW-1:0] word, logic [EW-1:0] e_vec, bit valid);
      exp_t e;
      check_out();
      d        = word;
      err      = e_vec;
      v_in     = valid;
      last_d   = word;
      last_drv = 1'b1;
      for (int unsigned c = 0; c < NCW; c++) begin
        int unsigned n = 0;
        for (int unsigned p = 0; p < CWN; p++) n += e_vec[(p<K)?c*K+p : DW+c*R+p-K];
        wt[c] = 8'(n);
      end
      if (valid) begin
        e.d      = word;
        e.stored = word ^ e_vec[DW-1:0];
        e.wt     = wt;
        for (int unsigned c = 0; c < NCW; c++) begin
          bit [127:0] q;
          bit s, dd;
          bit [15:0] sy;
          m.decode(128'(e.stored[c*K+:K]), 16'(m.encode(128'(word[c*K+:K])
                   ) ^ 16'(e_vec[DW+c*R+:R])), q, s, dd, sy);
          e.q[c*K+:K]   = q[K-1:0];
          e.sec[c]      = s;
          e.ded[c]      = dd;
          e.syn[c*R+:R] = sy[R-1:0];
        end
        exp_q.push_back(e);
        n_vec++;
      end
    endtask

    // One valid word, preceded by a gap of random length in the staged sweeps.
    task automatic send(logic [DW-1:0] word, logic [EW-1:0] e_vec);
      if ((PIPE == 1) && ($urandom % 8 == 0)) begin
        @(negedge clk);
        put(rand_word(), '0, 1'b0);
      end
      @(negedge clk);
      put(word, e_vec, 1'b1);
    endtask

    function automatic logic [EW-1:0] rand_errors();
      logic [EW-1:0] e = '0;
      for (int unsigned c = 0; c < NCW; c++) begin
        int unsigned r = $urandom % 100;
        int unsigned n = (r < 35) ? 0 : (r < 70) ? 1 : (r < 92) ? 2 : (r < 97) ? 3 : 4;
        int unsigned placed = 0;
        while (placed < n) begin
          logic [EW-1:0] one = pos_err(c, $urandom % CWN);
          if ((e & one) == '0) begin
            e |= one;
            placed++;
          end
        end
      end
      return e;
    endfunction

    initial begin
      string msg;
      done[g]  = 1'b0;
      rst_n    = 1'b0;
      v_in     = 1'b0;
      d        = '0;
      err      = '0;
      last_drv = 1'b0;
      n_vec    = 0;
      foreach (n_err[i]) n_err[i] = 0;
      // cells_test_ctrl::start has read the seed at time 0.
      repeat (3) @(negedge clk);
      void'($urandom(cells_test_ctrl::seed * NUM_CFG + g));
      m = new(K);
      if ((m.r != R) || ($bits(chk) != NCW * R) || ($bits(u_enc.check_o) != NCW * R)) begin
        cells_test_ctrl::error($sformatf("cfg %0d: %0d check bits, chapter table %0d", g, m.r, R));
      end
      msg = m.self_check();
      if (msg != "") cells_test_ctrl::error($sformatf("cfg %0d: %s", g, msg));
      $display("cfg %0d: data %0d, codewords %0d x (%0d + %0d), stage %0d", g, DW, NCW, K, R, PIPE);
      $display("cfg %0d: row weights %0d to %0d, syndrome depth %0d levels of two-input XOR", g,
               m.min_row(), m.max_row(), m.syn_depth());
      rst_n = 1'b1;
      case (MODE)
        MODE_SWEEP: begin
          // Every single error position on random words.
          for (int unsigned t = 0; t < 100; t++) begin
            logic [DW-1:0] w = rand_word();
            for (int unsigned p = 0; p < CWN; p++) send(w, pos_err(0, p));
            send(w, '0);
          end
          // Every double error on four words.
          for (int unsigned t = 0; t < 4; t++) begin
            logic [DW-1:0] w = rand_word();
            for (int unsigned p = 0; p < CWN; p++) begin
              for (int unsigned q = p + 1; q < CWN; q++) send(w, pos_err(0, p) | pos_err(0, q));
            end
          end
          // A random sample of double errors on random words.
          for (int unsigned t = 0; t < 5000; t++) begin
            int unsigned p = $urandom % CWN;
            int unsigned q = (p + 1 + $urandom % (CWN - 1)) % CWN;
            send(rand_word(), pos_err(0, p) | pos_err(0, q));
          end
        end
        MODE_EXHAUST: begin
          for (int unsigned v = 0; v < (1 << DW); v++) begin
            send(DW'(v), '0);
            for (int unsigned p = 0; p < CWN; p++) begin
              send(DW'(v), pos_err(0, p));
              for (int unsigned q = p + 1; q < CWN; q++)
              send(DW'(v), pos_err(0, p) | pos_err(0, q));
            end
          end
        end
        default: begin
          for (int unsigned t = 0; t < 20000; t++) begin
            @(negedge clk);
            if ((PIPE == 1) && (t == 10000)) begin
              // Reset in mid-traffic: the word in the stage register is dropped.
              check_out();
              exp_q.delete();
              rst_n = 1'b0;
              v_in = 1'b0;
              last_drv = 1'b0;
              repeat (2) @(negedge clk);
              rst_n = 1'b1;
              @(negedge clk);
            end
            put(rand_word(), rand_errors(), ($urandom % 5) != 0);
          end
        end
      endcase
      @(negedge clk);
      put('0, '0, 1'b0);
      @(negedge clk);
      put('0, '0, 1'b0);
      if (exp_q.size() != 0) begin
        cells_test_ctrl::error($sformatf("cfg %0d: %0d words never came out", g, exp_q.size()));
      end
      $display("cfg %0d: %0d words; codewords with 0, 1, 2, 3, 4 errors: %0d %0d %0d %0d %0d", g,
               n_vec, n_err[0], n_err[1], n_err[2], n_err[3], n_err[4]);
      if ((n_err[1] == 0) || (n_err[2] == 0)) begin
        cells_test_ctrl::error($sformatf("cfg %0d: no single or no double error checked", g));
      end
      done[g] = 1'b1;
    end

    // The code's guarantees as concurrent properties, per codeword: the error-free word
    // comes out clean, a single error is corrected, a double error is detected and the
    // stored data passed on.
    for (genvar c = 0; c < NCW; c++) begin : g_sva
      if (PIPE == 0) begin : g_comb
        a_clean :
        assert property (@(posedge clk) disable iff (!rst_n)
          (v_out && (wt[c] == 0)) |-> (!sec[c] && !ded[c] && (dat_out[c*K+:K] == d[c*K+:K])));
        a_single :
        assert property (@(posedge clk) disable iff (!rst_n)
          (v_out && (wt[c] == 1)) |-> (sec[c] && !ded[c] && (dat_out[c*K+:K] == d[c*K+:K])));
        a_double :
        assert property (@(posedge clk) disable iff (!rst_n)
          (v_out && (wt[c] == 2)) |-> (ded[c] && !sec[c] && (dat_out[c*K+:K] == dat_in[c*K+:K])));
      end else begin : g_pipe
        // The word of the previous rising edge, which the staged decoder shows now.
        logic [K-1:0] d_p;
        logic [K-1:0] dat_in_p;
        logic [  7:0] wt_p;
        always @(posedge clk) begin
          d_p      <= d[c*K+:K];
          dat_in_p <= dat_in[c*K+:K];
          wt_p     <= wt[c];
        end
        a_clean :
        assert property (@(posedge clk) disable iff (!rst_n)
          (v_out && (wt_p == 0)) |-> (!sec[c] && !ded[c] && (dat_out[c*K+:K] == d_p)))
        else
          $error(
              "cfg %0d codeword %0d: clean word %0h came out as %0h sec %0b ded %0b",
              g,
              c,
              d_p,
              dat_out[c*K+:K],
              sec[c],
              ded[c]
          );
        a_single :
        assert property (@(posedge clk) disable iff (!rst_n)
          (v_out && (wt_p == 1)) |-> (sec[c] && !ded[c] && (dat_out[c*K+:K] == d_p)))
        else
          $error(
              "cfg %0d codeword %0d: single error on %0h came out as %0h sec %0b ded %0b",
              g,
              c,
              d_p,
              dat_out[c*K+:K],
              sec[c],
              ded[c]
          );
        a_double :
        assert property (@(posedge clk) disable iff (!rst_n)
          (v_out && (wt_p == 2)) |-> (ded[c] && !sec[c] && (dat_out[c*K+:K] == dat_in_p)))
        else
          $error(
              "cfg %0d codeword %0d: double error on %0h came out as %0h sec %0b ded %0b",
              g,
              c,
              dat_in_p,
              dat_out[c*K+:K],
              sec[c],
              ded[c]
          );
      end
    end
  end

  initial begin
    cells_test_ctrl::start("cells_secded");
    #1ns;
    wait (&done);
    cells_test_ctrl::finish();
  end

endmodule
