// tb_cells_bits: unit test of idn_popcount, idn_lzc and idn_onehot_to_bin.
// Function: exhaustive for 1-, 5- and 8-bit inputs, random (sparse and dense patterns)
//   for 37- and 64-bit inputs. Expected values from plain loops over the bits.
module tb_cells_bits;
  import cells_tb_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 20000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (200000) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  localparam int unsigned NUM_W = 5;
  localparam int unsigned WIDTHS[NUM_W] = '{1, 5, 8, 37, 64};
  logic [NUM_W-1:0] done;

  for (genvar g = 0; g < NUM_W; g++) begin : g_w
    localparam int unsigned W = WIDTHS[g];
    localparam int unsigned CNT_W = $clog2(W + 1);
    localparam int unsigned IDX_W = (W > 1) ? $clog2(W) : 1;

    logic [    W-1:0] in;
    logic [CNT_W-1:0] pop;
    logic [IDX_W-1:0] tz;
    logic             tz_empty;
    logic [IDX_W-1:0] lz;
    logic             lz_empty;
    logic [IDX_W-1:0] bin;

    idn_popcount #(
        .WIDTH(W)
    ) u_pop (
        .in_i (in),
        .cnt_o(pop)
    );
    idn_lzc #(
        .WIDTH(W),
        .MODE_LEADING(1'b0)
    ) u_tz (
        .in_i(in),
        .cnt_o(tz),
        .empty_o(tz_empty)
    );
    idn_lzc #(
        .WIDTH(W),
        .MODE_LEADING(1'b1)
    ) u_lz (
        .in_i(in),
        .cnt_o(lz),
        .empty_o(lz_empty)
    );
    idn_onehot_to_bin #(
        .N(W)
    ) u_oh (
        .clk_i(clk),
        .rst_ni(1'b1),
        .onehot_i(in & (~in + W'(1))),
        .bin_o(bin)
    );

    function automatic void check();
      int unsigned n;
      int          first;
      int          last;
      n     = 0;
      first = -1;
      last  = -1;
      for (int i = 0; i < W; i++) begin
        if (in[i]) begin
          n++;
          if (first < 0) first = i;
          last = i;
        end
      end
      if (32'(pop) != n) begin
        cells_test_ctrl::error($sformatf("W=%0d popcount(%0h) = %0d, expected %0d", W, in, pop, n));
      end
      if (tz_empty !== (n == 0) || lz_empty !== (n == 0)) begin
        cells_test_ctrl::error($sformatf("W=%0d empty flags for %0h", W, in));
      end
      if ((n != 0) && (32'(tz) != first)) begin
        cells_test_ctrl::error(
            $sformatf("W=%0d trailing zeros of %0h = %0d, expected %0d", W, in, tz, first));
      end
      if ((n != 0) && (32'(lz) != W - 1 - last)) begin
        cells_test_ctrl::error(
            $sformatf("W=%0d leading zeros of %0h = %0d, expected %0d", W, in, lz, W - 1 - last));
      end
      if ((n != 0) && (32'(bin) != first)) begin
        cells_test_ctrl::error($sformatf("W=%0d index of one-hot bit %0d = %0d", W, first, bin));
      end
      if ((n == 0) && ((tz != '0) || (lz != '0) || (bin != '0))) begin
        cells_test_ctrl::error($sformatf("W=%0d outputs not zero for a zero input", W));
      end
    endfunction

    initial begin
      done[g] = 1'b0;
      @(posedge clk);
      if (W <= 8) begin
        for (int v = 0; v < (1 << W); v++) begin
          in = W'(v);
          #1ns check();
        end
      end else begin
        for (int k = 0; k < RANDOM_VECTORS; k++) begin
          logic [63:0] r;
          r = {$urandom, $urandom};
          case (k % 4)
            0:       r = r & {$urandom, $urandom} & {$urandom, $urandom};  // sparse
            1:       r = r | {$urandom, $urandom};  // dense
            2:       r = 64'(1) << ($urandom % W);  // one bit
            default: ;
          endcase
          in = W'(r);
          #1ns check();
        end
      end
      done[g] = 1'b1;
    end
  end

  initial begin
    cells_test_ctrl::start("cells_bits");
    #1ns;
    wait (&done);
    cells_test_ctrl::finish();
  end

endmodule
