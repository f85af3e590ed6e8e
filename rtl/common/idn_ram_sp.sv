// idn_ram_sp: single-port synchronous RAM wrapper (one read/write port, no write mask).
// Function: DEPTH words of WIDTH bits. A request (req_i) with we_i writes wdata_i at
//   addr_i, without we_i reads addr_i. Arrays of up to 4,096 bits are a flop array. With
//   IDN_ASAP7_MACROS defined, larger arrays are tiled from the ASAP7 single-port macro that
//   covers WIDTH x DEPTH in the smallest area: columns split the word, rows split the
//   address range (the row is selected by the upper address bits).
// Latency: rdata_o is valid the cycle after a read. After a write or an idle cycle rdata_o
//   is undefined (the macros do not hold it); the simulation model drives X then.
// Handshakes: none; a request is accepted every cycle.
module idn_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Access port
    input  logic             req_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  if ((WIDTH < 1) || (DEPTH < 2)) begin : g_check_size
    $error("idn_ram_sp: WIDTH must be at least 1 and DEPTH at least 2");
  end

`ifdef IDN_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > idn_ram_pkg::IDN_RAM_FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO = idn_ram_pkg::idn_ram_pick(1'b0, WIDTH, DEPTH);
    localparam int unsigned MW = idn_ram_pkg::idn_sp_width(MACRO);
    localparam int unsigned MD = idn_ram_pkg::idn_sp_depth(MACRO);
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned NCOL = idn_ram_pkg::idn_ceil_div(WIDTH, MW);
    localparam int unsigned NROW = idn_ram_pkg::idn_ceil_div(DEPTH, MD);
    localparam int unsigned ROW_W = (NROW > 1) ? $clog2(NROW) : 1;
    localparam int unsigned FULL_AW = MAW + ROW_W;

    logic [FULL_AW-1:0]              addr_full;
    logic [  ROW_W-1:0]              row;
    logic [  ROW_W-1:0]              rd_row_q;
    logic [NCOL*MW-1:0]              wdata_pad;
    logic [   NROW-1:0][NCOL*MW-1:0] rdata_row;

    // Upper address bits beyond the RAM depth select the row (zero when NROW = 1).
    assign addr_full = FULL_AW'(addr_i);
    assign row       = (NROW > 1) ? addr_full[FULL_AW-1:MAW] : '0;
    assign wdata_pad = (NCOL * MW)'(wdata_i);

    for (genvar r = 0; r < NROW; r++) begin : g_row
      for (genvar c = 0; c < NCOL; c++) begin : g_col
        idn_ram_sp_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (req_i && (row == ROW_W'(r))),
            .we_i   (we_i),
            .addr_i (addr_full[MAW-1:0]),
            .wdata_i(wdata_pad[c*MW+:MW]),
            .rdata_o(rdata_row[r][c*MW+:MW])
        );
      end
    end

    // The row of a read selects the read data in the next cycle.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rd_row_q <= row;
      end
    end

    assign rdata_o = rdata_row[rd_row_q][WIDTH-1:0];

  end else begin : g_array
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

`ifndef SYNTHESIS
    // Model the macro: read data is only defined after a read.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end else begin
        rdata_q <= 'x;
      end
    end
`else
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end
`endif

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // The requesters reset asynchronously; in simulation from a random power-up state the
  // first clock edge can come before any reset edge, so the checks start after it.
  logic chk_en_q;
  initial chk_en_q = 1'b0;
  always @(posedge clk_i) chk_en_q <= 1'b1;
  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!chk_en_q) req_i |-> (32'(addr_i) < DEPTH))
  else $error("idn_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
