// tb_cells_credit_cnt: unit test of idn_credit_cnt.
// Function: counters with MAX 5 (one return per cycle) and MAX 12 (up to 4 returns per
//   cycle). The sender takes a credit at random whenever has_credit_o is high; each taken
//   credit comes back after a random delay of 1 to 20 cycles, returns of one cycle
//   combined into ret_i up to the per-cycle limit (the rest waits). A reference count
//   (MAX minus credits outstanding) is checked against avail_o and has_credit_o every
//   cycle, with resets in mid-traffic. Also checks that the sender can use every credit
//   (avail_o reaches 0 under a greedy sender and MAX when idle).
module tb_cells_credit_cnt;
  import cells_tb_pkg::*;

  localparam int unsigned CYCLES = 30000;

  logic        clk;
  logic        rst_n;
  int unsigned take_pct;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (2 * CYCLES) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  for (genvar g = 0; g < 2; g++) begin : g_cnt
    localparam int unsigned MAX = (g == 0) ? 5 : 12;
    localparam int unsigned MAX_RET = (g == 0) ? 1 : 4;
    localparam int unsigned CNT_W = $clog2(MAX + 1);
    localparam int unsigned RET_W = $clog2(MAX_RET + 1);

    logic take;
    logic has_credit;
    logic [CNT_W-1:0] avail;
    logic [RET_W-1:0] ret;
    int unsigned outstanding;  // model: credits taken, not yet returned
    int unsigned due[$];  // return times of outstanding credits
    int unsigned now;
    bit seen_zero;
    bit seen_max;

    idn_credit_cnt #(
        .MAX    (MAX),
        .MAX_RET(MAX_RET)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .take_i      (take),
        .has_credit_o(has_credit),
        .avail_o     (avail),
        .ret_i       (ret)
    );

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take <= 1'b0;
        ret  <= '0;
        outstanding = 0;
        due.delete();
        now = 0;
      end else begin
        now++;
        // Check the state against the model, then apply this cycle's take and returns.
        if (32'(avail) != MAX - outstanding) begin
          cells_test_ctrl::error(
              $sformatf("MAX=%0d: avail %0d, expected %0d", MAX, avail, MAX - outstanding));
        end
        if (has_credit != (outstanding < MAX)) begin
          cells_test_ctrl::error($sformatf("MAX=%0d: has_credit %0b", MAX, has_credit));
        end
        if (avail == 0) seen_zero = 1'b1;
        if (32'(avail) == MAX) seen_max = 1'b1;
        outstanding = outstanding + 32'(take) - 32'(ret);
        if (take) begin
          due.push_back(now + cells_test_ctrl::urange(1, 20));
        end
        // Next cycle: take only with a credit left after this cycle's take.
        take <= (outstanding < MAX) && (($urandom % 100) < take_pct);
        begin
          int unsigned n;
          n = 0;
          due.sort();
          while ((due.size() != 0) && (due[0] <= now + 1) && (n < MAX_RET)) begin
            void'(due.pop_front());
            n++;
          end
          ret <= RET_W'(n);
        end
      end
    end
  end

  initial begin
    cells_test_ctrl::start("cells_credit_cnt");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    take_pct = 100;
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;
    for (int p = 0; p < 12; p++) begin
      take_pct = (p % 3 == 0) ? 100 : cells_test_ctrl::urange(0, 100);
      repeat (CYCLES / 12) @(posedge clk);
      if (p == 5) begin
        #0.3ns rst_n = 1'b0;
        @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end
    take_pct = 0;
    repeat (40) @(posedge clk);
    for (int g = 0; g < 2; g++) begin
      bit z;
      bit m;
      z = (g == 0) ? g_cnt[0].seen_zero : g_cnt[1].seen_zero;
      m = (g == 0) ? g_cnt[0].seen_max : g_cnt[1].seen_max;
      if (!z || !m) begin
        cells_test_ctrl::error($sformatf("counter %0d: range not covered", g));
      end
    end
    cells_test_ctrl::finish();
  end

endmodule
