// tb_cells_ram_sp_env: drives and checks one idn_ram_sp instance.
// Function: random reads and writes (address range in bursts, so words are read back
//   soon after they are written), a reference array with a written flag per word, and a
//   check of rdata_o in the cycle after each read of a written word. done_o rises after
//   CYCLES accesses.
module tb_cells_ram_sp_env #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 20000,
    parameter string       TAG    = "ram_sp"
) (
    input  logic clk_i,
    output logic done_o
);
  import cells_tb_pkg::*;

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                    req;
  logic                    we;
  logic        [   AW-1:0] addr;
  logic        [WIDTH-1:0] wdata;
  logic        [WIDTH-1:0] rdata;
  logic        [WIDTH-1:0] model     [DEPTH];
  bit                      written   [DEPTH];
  bit                      check_q;
  logic        [WIDTH-1:0] exp_q;
  int unsigned             reads = 0;

  idn_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Whole 32-bit random words, then truncated (no partial out-of-range writes).
  function automatic logic [WIDTH-1:0] rand_word();
    logic [((WIDTH + 31) / 32) * 32 - 1:0] v;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      v[i*32+:32] = $urandom;
    end
    return v[WIDTH-1:0];
  endfunction

  initial begin
    int unsigned base;
    req     = 1'b0;
    we      = 1'b0;
    addr    = '0;
    wdata   = '0;
    done_o  = 1'b0;
    check_q = 1'b0;
    base    = 0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(posedge clk_i);
      // Check the read of the previous cycle.
      if (check_q) begin
        reads++;
        if (rdata !== exp_q) begin
          cells_test_ctrl::error($sformatf("%s: read %0h, expected %0h", TAG, rdata, exp_q));
        end
      end
      check_q = req && !we && written[addr];
      exp_q   = model[addr];
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      // Next access: a window of 8 words moves every 64 cycles; some accesses anywhere.
      if ((c % 64) == 0) base = $urandom % DEPTH;
      #0.1ns;
      req   = ($urandom % 4) != 0;
      we    = ($urandom % 2) != 0;
      addr  = AW'((($urandom % 8) == 0) ? ($urandom % DEPTH) : ((base + $urandom % 8) % DEPTH));
      wdata = rand_word();
    end
    @(posedge clk_i);
    if (reads < CYCLES / 8) begin
      cells_test_ctrl::error($sformatf("%s: only %0d reads checked", TAG, reads));
    end
    done_o = 1'b1;
  end

endmodule
