// tb_cells_fifo_env: drives and checks one idn_fifo instance.
// Function: a source that holds valid and data until accepted, a sink with random ready,
//   both with a busy probability changed per phase by the top; a scoreboard queue gives
//   the expected order and the expected count. Checks count_o, in_ready_o and out_valid_o
//   against the model every cycle, and the data at every pop. Reset by the top clears the
//   model. In the streaming phase (both sides always on) it measures pops per cycle.
module tb_cells_fifo_env #(
    parameter type         T            = logic  [15:0],
    parameter int unsigned DEPTH        = 4,
    parameter bit          FALL_THROUGH = 1'b0,
    parameter bit          USE_RAM      = 1'b0,
    parameter string       TAG          = "fifo"
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned in_busy_pct,   // probability that the source idles in a cycle
    input  int unsigned out_busy_pct,  // probability that the sink stalls in a cycle
    input  logic        measure_i,     // streaming phase: count pops per cycle
    output int unsigned pops_o,
    output int unsigned cycles_o
);
  import cells_tb_pkg::*;

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned STUCK_MAX = 8;

  logic                             in_valid;
  logic                             in_ready;
  T                                 in_data;
  logic                             out_valid;
  logic                             out_ready;
  T                                 out_data;
  logic                 [CNT_W-1:0] count;
  int unsigned                      stuck;

  cells_scoreboard #(T)             sb = new(TAG);

  idn_fifo #(
      .T           (T),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH),
      .USE_RAM     (USE_RAM)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Whole 32-bit random words, then truncated (no partial out-of-range writes).
  function automatic T rand_data();
    logic [(($bits(T) + 31) / 32) * 32 - 1:0] v;
    for (int i = 0; i < ($bits(T) + 31) / 32; i++) begin
      v[i*32+:32] = $urandom;
    end
    return T'(v[$bits(T)-1:0]);
  endfunction

  // Source and sink, driven after the clock edge.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= (($urandom % 100) >= in_busy_pct);
        in_data  <= rand_data();
      end
      out_ready <= (($urandom % 100) >= out_busy_pct);
    end
  end

  // Model and checks, sampled at the clock edge (before the drivers above update).
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      sb.clear();
      stuck    = 0;
      pops_o   = 0;
      cycles_o = 0;
    end else begin
      if (32'(count) != sb.size()) begin
        cells_test_ctrl::error($sformatf("%s: count %0d, model %0d", TAG, count, sb.size()));
      end
      if (in_ready != (sb.size() < DEPTH)) begin
        cells_test_ctrl::error($sformatf("%s: in_ready %0b with %0d held", TAG, in_ready, sb.size()
                               ));
      end
      if (!USE_RAM && (out_valid != ((sb.size() != 0) || (FALL_THROUGH && in_valid)))) begin
        cells_test_ctrl::error($sformatf(
                               "%s: out_valid %0b with %0d held", TAG, out_valid, sb.size()));
      end
      if (USE_RAM && out_valid && (sb.size() == 0)) begin
        cells_test_ctrl::error($sformatf("%s: out_valid while empty", TAG));
      end
      // The RAM variant may lag by its read latency, never longer.
      stuck = (sb.size() != 0 && !out_valid) ? stuck + 1 : 0;
      if (stuck > STUCK_MAX) begin
        cells_test_ctrl::error($sformatf("%s: entries held without out_valid", TAG));
      end
      if (in_valid && in_ready) begin
        sb.push(in_data);
      end
      if (out_valid && out_ready) begin
        sb.check(out_data);
      end
      if (measure_i) begin
        cycles_o++;
        if (out_valid && out_ready) begin
          pops_o++;
        end
      end
    end
  end

  final begin
    $display("%s: %0d pushed, %0d popped", TAG, sb.pushed, sb.popped);
  end

endmodule
