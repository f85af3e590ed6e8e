// tb_cells_rr_arb: unit test of idn_rr_arb.
// Function: arbiters of 4, 5 and 1 requesters driven by random requesters with multi-beat
//   locked transfers and a random downstream acknowledge. A reference model (index-based
//   round robin: the first requester after the last one served, the grant held while not
//   acknowledged or locked) gives the expected grant every cycle; the test also checks
//   the index output, that a waiting requester sees fewer than N transfers of others, and
//   that a requester always gets a grant when the arbiter is free (one grant per cycle).
module tb_cells_rr_arb;
  import cells_tb_pkg::*;

  localparam int unsigned CYCLES = 40000;

  logic clk;
  logic rst_n;
  int unsigned req_pct;
  int unsigned ack_pct;
  int unsigned pause_pct;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (2 * CYCLES) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  for (genvar g = 0; g < 3; g++) begin : g_arb
    localparam int unsigned N = (g == 0) ? 4 : (g == 1) ? 5 : 1;
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

    logic        [    N-1:0] req;
    logic        [    N-1:0] gnt;
    logic        [IDX_W-1:0] gnt_idx;
    logic                    ack;
    logic                    lock;
    int unsigned             done     [N];
    // Reference model state
    int unsigned             last;
    bit                      held;
    bit                      locked;
    int unsigned             held_idx;
    int unsigned             others   [N];
    logic        [    N-1:0] exp;

    tb_cells_arb_driver #(
        .N(N)
    ) u_drv (
        .clk_i(clk),
        .rst_ni(rst_n),
        .req_pct(req_pct),
        .ack_pct(ack_pct),
        .pause_pct(pause_pct),
        .gnt_i(gnt),
        .req_o(req),
        .ack_o(ack),
        .lock_o(lock),
        .done_o(done)
    );

    idn_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .req_i    (req),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .ack_i    (ack),
        .lock_i   (lock)
    );

    always_comb begin
      exp = '0;
      if (held || locked) begin
        exp[held_idx] = req[held_idx];
      end else begin
        for (int j = N; j >= 1; j--) begin
          if (req[(last+j)%N]) begin
            exp = '0;
            exp[(last+j)%N] = 1'b1;
          end
        end
      end
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last = N - 1;
        held = 1'b0;
        locked = 1'b0;
        held_idx = 0;
        for (int i = 0; i < N; i++) others[i] = 0;
      end else begin
        if (gnt !== exp) begin
          cells_test_ctrl::error($sformatf("N=%0d: grant %b, expected %b (req %b)", N, gnt, exp, req
                                 ));
        end
        if ((gnt != '0) && (gnt[gnt_idx] !== 1'b1)) begin
          cells_test_ctrl::error($sformatf("N=%0d: index %0d for grant %b", N, gnt_idx, gnt));
        end
        held = 1'b0;
        for (int i = 0; i < N; i++) begin
          if (exp[i]) begin
            held_idx = i;
            held     = !ack;
            if (ack) begin
              locked = lock;
              if (!lock) last = i;
            end
          end
        end
        // Fairness: transfers of others while a requester waits.
        for (int i = 0; i < N; i++) begin
          if (!req[i] || exp[i]) begin
            others[i] = 0;
          end else if (ack && !lock && (exp != '0)) begin
            others[i]++;
            if (others[i] >= N) begin
              cells_test_ctrl::error($sformatf("N=%0d: requester %0d starved", N, i));
            end
          end
        end
      end
    end
  end

  initial begin
    int unsigned total;
    cells_test_ctrl::start("cells_rr_arb");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    req_pct   = 50;
    ack_pct   = 70;
    pause_pct = 20;
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;
    for (int p = 0; p < 20; p++) begin
      req_pct   = cells_test_ctrl::urange(5, 100);
      ack_pct   = cells_test_ctrl::urange(10, 100);
      pause_pct = cells_test_ctrl::urange(0, 50);
      repeat (CYCLES / 20) @(posedge clk);
      if (p == 9) begin
        #0.3ns rst_n = 1'b0;
        @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end
    total = 0;
    for (int i = 0; i < 4; i++) total += g_arb[0].done[i];
    if (total < 1000) begin
      cells_test_ctrl::error($sformatf("only %0d transfers", total));
    end
    cells_test_ctrl::finish();
  end

endmodule
