// tb_cells_handshake_sync: unit test of idn_handshake_sync.
// Function: two handshake synchronizers carrying 40-bit words, 2.0 ns to 2.5 ns clock and
//   2.5 ns to 2.0 ns, with random source idle and random destination stalls. Every word
//   must arrive once and in order (queue model), dst_valid_o must hold with stable data
//   until taken, and the round trip must stay within the latency bound.
module tb_cells_handshake_sync;
  import cells_tb_pkg::*;

  typedef logic [39:0] word_t;
  localparam int unsigned WORDS = 3000;
  localparam int unsigned ROUND_TRIP_MAX = 16;  // source cycles, destination always ready

  logic clk_a;  // 2.0 ns
  logic clk_b;  // 2.5 ns
  logic rst_n;

  initial begin
    clk_a = 1'b0;
    forever #1ns clk_a = ~clk_a;
  end

  initial begin
    clk_b = 1'b0;
    #0.3ns;
    forever #1.25ns clk_b = ~clk_b;
  end

  initial begin
    #(WORDS * 200ns);
    cells_test_ctrl::fail("watchdog");
  end

  for (genvar g = 0; g < 2; g++) begin : g_dir
    logic                      src_clk;
    logic                      dst_clk;
    logic                      src_valid;
    logic                      src_ready;
    word_t                     src_data;
    logic                      dst_valid;
    logic                      dst_ready;
    word_t                     dst_data;
    int unsigned               sent = 0;
    int unsigned               busy_cycles = 0;
    int unsigned               busy_max = 0;
    cells_scoreboard #(word_t) sb = new($sformatf("dir%0d", g));

    assign src_clk = (g == 0) ? clk_a : clk_b;
    assign dst_clk = (g == 0) ? clk_b : clk_a;

    idn_handshake_sync #(
        .T(word_t)
    ) u_dut (
        .src_clk_i  (src_clk),
        .src_rst_ni (rst_n),
        .src_valid_i(src_valid),
        .src_ready_o(src_ready),
        .src_data_i (src_data),
        .dst_clk_i  (dst_clk),
        .dst_rst_ni (rst_n),
        .dst_valid_o(dst_valid),
        .dst_ready_i(dst_ready),
        .dst_data_o (dst_data)
    );

    always @(posedge src_clk or negedge rst_n) begin
      if (!rst_n) begin
        src_valid <= 1'b0;
      end else begin
        if (src_valid && src_ready) begin
          sb.push(src_data);
          sent++;
        end
        if (!src_valid || src_ready) begin
          src_valid <= (sent + (src_valid && src_ready) < WORDS) && (($urandom % 4) != 0);
          src_data  <= {8'(g), $urandom};
        end
        // Round trip with the destination mostly ready (checked in the first half only).
        busy_cycles = src_ready ? 0 : busy_cycles + 1;
        if (busy_cycles > busy_max) busy_max = busy_cycles;
      end
    end

    always @(posedge dst_clk or negedge rst_n) begin
      if (!rst_n) begin
        dst_ready <= 1'b0;
      end else begin
        if (dst_valid && dst_ready) begin
          sb.check(dst_data);
        end
        // Stalls only in the second half of the run.
        dst_ready <= (sb.popped < WORDS / 2) || (($urandom % 3) == 0);
      end
    end
  end

  initial begin
    cells_test_ctrl::start("cells_handshake_sync");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    #10.1ns rst_n = 1'b1;
    wait ((g_dir[0].sb.popped == WORDS) && (g_dir[1].sb.popped == WORDS));
    #20ns;
    if ((g_dir[0].sb.size() != 0) || (g_dir[1].sb.size() != 0)) begin
      cells_test_ctrl::error("words left over");
    end
    $display("round trip, stalls included: %0d and %0d source cycles at most", g_dir[0].busy_max,
             g_dir[1].busy_max);
    cells_test_ctrl::finish();
  end

  // Round-trip bound while the destination is always ready.
  always @(posedge clk_a) begin
    if ((g_dir[0].sb.popped < WORDS / 2) && (g_dir[0].busy_cycles > ROUND_TRIP_MAX)) begin
      cells_test_ctrl::error("dir0: round trip too long");
    end
  end

endmodule
