// tb_cells_wrr_arb: unit test of idn_wrr_arb.
// Function: arbiters of 4 and 3 requesters with 8-bit weights, random requesters with
//   multi-beat locked transfers and a random downstream acknowledge. The weights change
//   per phase (small, zero, mixed, and the maximum 255) and now and then within a phase.
//   A reference model (index-based: the turn owner keeps priority for up to its weight
//   of transfers, a weight of 0 counts as 1) gives the expected grant every cycle; the
//   test also checks that a waiting requester sees at most (N - 1) times the largest
//   weight of transfers of others, and the share of grants under full load.
module tb_cells_wrr_arb;
  import cells_tb_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WEIGHT_W = 8;

  logic        clk;
  logic        rst_n;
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

  for (genvar g = 0; g < 2; g++) begin : g_arb
    localparam int unsigned N = (g == 0) ? 4 : 3;
    localparam int unsigned IDX_W = $clog2(N);

    logic        [    N-1:0]               req;
    logic        [    N-1:0][WEIGHT_W-1:0] weight;
    logic        [    N-1:0]               gnt;
    logic        [IDX_W-1:0]               gnt_idx;
    logic                                  ack;
    logic                                  lock;
    int unsigned                           done       [N];
    // Reference model state
    int unsigned                           ptr;
    int                                    owner;
    int unsigned                           used;
    bit                                    held;
    bit                                    locked;
    int unsigned                           held_idx;
    int unsigned                           others     [N];
    int unsigned                           weight_max;
    logic        [    N-1:0]               exp;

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

    idn_wrr_arb #(
        .N       (N),
        .WEIGHT_W(WEIGHT_W)
    ) u_dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .req_i    (req),
        .weight_i (weight),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .ack_i    (ack),
        .lock_i   (lock),
        .cancel_i (1'b0)
    );

    always_comb begin
      exp = '0;
      if (held || locked) begin
        exp[held_idx] = req[held_idx];
      end else begin
        for (int j = N - 1; j >= 0; j--) begin
          if (req[(ptr+j)%N]) begin
            exp = '0;
            exp[(ptr+j)%N] = 1'b1;
          end
        end
      end
    end

    task automatic set_weights(int unsigned mode);
      for (int i = 0; i < N; i++) begin
        case (mode)
          0: weight[i] = WEIGHT_W'(1 + $urandom % 4);
          1: weight[i] = '0;
          2: weight[i] = WEIGHT_W'($urandom % 9);
          default: weight[i] = WEIGHT_W'((i == 0) ? 255 : $urandom % 3);
        endcase
      end
      weight_max = 1;
      for (int i = 0; i < N; i++) begin
        if (weight[i] > weight_max) weight_max = weight[i];
      end
      for (int i = 0; i < N; i++) others[i] = 0;
    endtask

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ptr      = 0;
        owner    = -1;
        used     = 0;
        held     = 1'b0;
        locked   = 1'b0;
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
              if (!lock) begin
                int unsigned used_next;
                int unsigned w;
                used_next = (owner == i) ? used + 1 : 1;
                w = (weight[i] == 0) ? 1 : weight[i];
                if (used_next >= w) begin
                  ptr   = (i + 1) % N;
                  owner = -1;
                  used  = 0;
                end else begin
                  ptr   = i;
                  owner = i;
                  used  = used_next;
                end
              end
            end
          end
        end
        for (int i = 0; i < N; i++) begin
          if (!req[i] || exp[i]) begin
            others[i] = 0;
          end else if (ack && !lock && (exp != '0)) begin
            others[i]++;
            if (others[i] > (N - 1) * weight_max) begin
              cells_test_ctrl::error($sformatf("N=%0d: requester %0d starved", N, i));
            end
          end
        end
      end
    end
  end

  task automatic set_all_weights(int unsigned mode);
    g_arb[0].set_weights(mode);
    g_arb[1].set_weights(mode);
  endtask

  initial begin
    int unsigned base[4];
    int unsigned got [4];
    cells_test_ctrl::start("cells_wrr_arb");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    set_all_weights(0);
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;

    // Directed: full load, single-beat transfers, weights 1, 2, 3, 4: grants in that ratio.
    req_pct   = 100;
    ack_pct   = 100;
    pause_pct = 0;
    for (int i = 0; i < 4; i++) g_arb[0].weight[i] = WEIGHT_W'(i + 1);
    g_arb[0].weight_max = 4;
    repeat (100) @(posedge clk);
    for (int i = 0; i < 4; i++) base[i] = g_arb[0].done[i];
    repeat (1000) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      got[i] = g_arb[0].done[i] - base[i];
    end
    $display("full-load transfers per requester (weights 1..4): %0d %0d %0d %0d", got[0], got[1],
             got[2], got[3]);
    for (int i = 1; i < 4; i++) begin
      if ((got[i] * 10 < got[0] * (i + 1) * 7) || (got[i] * 10 > got[0] * (i + 1) * 13)) begin
        cells_test_ctrl::error($sformatf(
                               "requester %0d: %0d transfers against %0d", i, got[i], got[0]));
      end
    end

    for (int p = 0; p < 20; p++) begin
      req_pct   = cells_test_ctrl::urange(5, 100);
      ack_pct   = cells_test_ctrl::urange(10, 100);
      pause_pct = cells_test_ctrl::urange(0, 50);
      set_all_weights(p % 4);
      repeat (CYCLES / 40) @(posedge clk);
      set_all_weights(p % 4);  // change within a phase
      repeat (CYCLES / 40) @(posedge clk);
      if (p == 9) begin
        #0.3ns rst_n = 1'b0;
        @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end
    cells_test_ctrl::finish();
  end

endmodule
