// tb_cells_pulse_sync: unit test of idn_pulse_sync.
// Function: two pulse synchronizers, 2.0 ns to 3.1 ns clock and 3.1 ns to 2.0 ns. The
//   source sends single-cycle pulses at random times whenever busy is low, including back
//   to back (the first cycle busy is low). Every pulse must arrive exactly once as a
//   single-cycle destination pulse within the latency bound, and busy must fall again.
module tb_cells_pulse_sync;
  import cells_tb_pkg::*;

  localparam int unsigned PULSES = 2000;
  localparam int unsigned LAT_MAX = 4;  // destination cycles from source pulse

  logic clk_a;  // 2.0 ns
  logic clk_b;  // 3.1 ns
  logic rst_n;

  initial begin
    clk_a = 1'b0;
    forever #1ns clk_a = ~clk_a;
  end

  initial begin
    clk_b = 1'b0;
    #0.4ns;
    forever #1.55ns clk_b = ~clk_b;
  end

  initial begin
    #(PULSES * 100ns);
    cells_test_ctrl::fail("watchdog");
  end

  // One source/destination pair per direction.
  for (genvar g = 0; g < 2; g++) begin : g_dir
    logic        src_clk;
    logic        dst_clk;
    logic        pulse;
    logic        busy;
    logic        dst_pulse;
    logic        dst_pulse_q;
    int unsigned sent = 0;
    int unsigned recv = 0;
    int unsigned wait_cycles = 0;

    assign src_clk = (g == 0) ? clk_a : clk_b;
    assign dst_clk = (g == 0) ? clk_b : clk_a;

    idn_pulse_sync u_dut (
        .src_clk_i  (src_clk),
        .src_rst_ni (rst_n),
        .src_pulse_i(pulse),
        .src_busy_o (busy),
        .dst_clk_i  (dst_clk),
        .dst_rst_ni (rst_n),
        .dst_pulse_o(dst_pulse)
    );

    always @(posedge src_clk or negedge rst_n) begin
      if (!rst_n) begin
        pulse <= 1'b0;
      end else begin
        if (pulse) begin
          sent++;
        end
        pulse <= !busy && !pulse && (sent < PULSES) && (($urandom % 3) != 0);
      end
    end

    always @(posedge dst_clk) begin
      if (rst_n) begin
        if (dst_pulse) begin
          recv++;
          if (dst_pulse_q) begin
            cells_test_ctrl::error($sformatf("dir %0d: destination pulse longer than 1", g));
          end
        end
        if (recv > sent + 1) begin
          cells_test_ctrl::error($sformatf("dir %0d: %0d received, %0d sent", g, recv, sent));
        end
        // A pulse in flight must arrive within the bound.
        wait_cycles = (recv < sent) ? wait_cycles + 1 : 0;
        if (wait_cycles > LAT_MAX + 2) begin
          cells_test_ctrl::error($sformatf("dir %0d: pulse late", g));
          wait_cycles = 0;
        end
      end
      dst_pulse_q = dst_pulse;
    end
  end

  initial begin
    cells_test_ctrl::start("cells_pulse_sync");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    #10.3ns rst_n = 1'b1;
    wait ((g_dir[0].sent == PULSES) && (g_dir[1].sent == PULSES));
    #50ns;
    for (int g = 0; g < 2; g++) begin
      int unsigned r;
      r = (g == 0) ? g_dir[0].recv : g_dir[1].recv;
      if (r != PULSES) begin
        cells_test_ctrl::error($sformatf("dir %0d: %0d of %0d pulses received", g, r, PULSES));
      end
    end
    if (g_dir[0].busy || g_dir[1].busy) begin
      cells_test_ctrl::error("busy still high at the end");
    end
    cells_test_ctrl::finish();
  end

endmodule
