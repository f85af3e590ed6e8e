// tb_cells_ram_tp_env: drives and checks one idn_ram_tp instance.
// Function: random writes and reads in the same cycles (addresses from a moving window,
//   so recent writes are read back), a reference array with a written flag per word, and
//   a check of rd_data_o in the cycle after each read of a written word. A read of the
//   word written in the same cycle is undefined and not checked. done_o rises after
//   CYCLES cycles.
module tb_cells_ram_tp_env #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 20000,
    parameter string       TAG    = "ram_tp"
) (
    input  logic clk_i,
    output logic done_o
);
  import cells_tb_pkg::*;

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                    wr_en;
  logic        [   AW-1:0] wr_addr;
  logic        [WIDTH-1:0] wr_data;
  logic                    rd_en;
  logic        [   AW-1:0] rd_addr;
  logic        [WIDTH-1:0] rd_data;
  logic        [WIDTH-1:0] model     [DEPTH];
  bit                      written   [DEPTH];
  bit                      check_q;
  logic        [WIDTH-1:0] exp_q;
  int unsigned             reads = 0;

  idn_ram_tp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // Whole 32-bit random words, then truncated (no partial out-of-range writes).
  function automatic logic [WIDTH-1:0] rand_word();
    logic [((WIDTH + 31) / 32) * 32 - 1:0] v;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      v[i*32+:32] = $urandom;
    end
    return v[WIDTH-1:0];
  endfunction

  function automatic logic [AW-1:0] rand_addr(int unsigned base);
    return AW'((($urandom % 8) == 0) ? ($urandom % DEPTH) : ((base + $urandom % 8) % DEPTH));
  endfunction

  initial begin
    int unsigned base;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    done_o  = 1'b0;
    check_q = 1'b0;
    base    = 0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(posedge clk_i);
      if (check_q) begin
        reads++;
        if (rd_data !== exp_q) begin
          cells_test_ctrl::error($sformatf("%s: read %0h, expected %0h", TAG, rd_data, exp_q));
        end
      end
      check_q = rd_en && written[rd_addr] && !(wr_en && (wr_addr == rd_addr));
      exp_q   = model[rd_addr];
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
      if ((c % 64) == 0) base = $urandom % DEPTH;
      #0.1ns;
      wr_en   = ($urandom % 3) != 0;
      rd_en   = ($urandom % 3) != 0;
      wr_addr = rand_addr(base);
      rd_addr = rand_addr(base);
      wr_data = rand_word();
    end
    @(posedge clk_i);
    if (reads < CYCLES / 8) begin
      cells_test_ctrl::error($sformatf("%s: only %0d reads checked", TAG, reads));
    end
    done_o = 1'b1;
  end

endmodule
