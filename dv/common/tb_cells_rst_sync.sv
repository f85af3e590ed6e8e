// tb_cells_rst_sync: unit test of idn_rst_sync.
// Function: a 2-stage and a 3-stage reset synchronizer. The reset request is asserted at
//   random times (also with the clock stopped): the output must fall in the same time
//   step. After release the output must rise exactly STAGES rising clock edges later,
//   on a rising edge, and stay high until the next request.
module tb_cells_rst_sync;
  import cells_tb_pkg::*;

  localparam int unsigned ROUNDS = 200;

  logic clk;
  logic clk_run;
  logic rst_req_n;
  logic rst2_n;
  logic rst3_n;

  initial begin
    clk = 1'b0;
    forever begin
      #1ns;
      if (clk_run) clk = ~clk;
    end
  end

  idn_rst_sync #(
      .STAGES(2)
  ) u_rst2 (
      .clk_i (clk),
      .rst_ni(rst_req_n),
      .rst_no(rst2_n)
  );
  idn_rst_sync #(
      .STAGES(3)
  ) u_rst3 (
      .clk_i (clk),
      .rst_ni(rst_req_n),
      .rst_no(rst3_n)
  );

  initial begin
    #(ROUNDS * 100ns);
    cells_test_ctrl::fail("watchdog");
  end

  // Count rising edges since the release; check the output at each edge.
  // The request changes at x.x3 ns (a 0.1 ns grid offset by 0.03 ns), the checks run at
  // x.1 ns, the clock edges at whole ns: no check coincides with a request change.
  int unsigned edges;
  always @(posedge clk) begin
    if (rst_req_n) begin
      edges++;
    end
    #0.1ns;
    if (rst2_n !== (rst_req_n && (edges >= 2))) begin
      cells_test_ctrl::error($sformatf("2-stage: output %0b after %0d edges", rst2_n, edges));
    end
    if (rst3_n !== (rst_req_n && (edges >= 3))) begin
      cells_test_ctrl::error($sformatf("3-stage: output %0b after %0d edges", rst3_n, edges));
    end
  end

  // Asynchronous assertion.
  always @(negedge rst_req_n) begin
    #1ps;
    edges = 0;
    if ((rst2_n !== 1'b0) || (rst3_n !== 1'b0)) begin
      cells_test_ctrl::error("output not asserted with the request");
    end
  end

  initial begin
    cells_test_ctrl::start("cells_rst_sync");
    clk_run   = 1'b1;
    rst_req_n = 1'b0;
    edges     = 0;
    #5.33ns;
    for (int r = 0; r < ROUNDS; r++) begin
      rst_req_n = 1'b1;
      #(cells_test_ctrl::urange(1, 40) * 0.4ns);
      if ((r % 7) == 3) begin
        clk_run = 1'b0;  // assertion without a clock
      end
      rst_req_n = 1'b0;
      #(cells_test_ctrl::urange(1, 20) * 0.3ns);
      clk_run = 1'b1;
      #(cells_test_ctrl::urange(1, 10) * 0.5ns);
    end
    cells_test_ctrl::finish();
  end

endmodule
