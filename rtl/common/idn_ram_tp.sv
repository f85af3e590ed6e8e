// idn_ram_tp: two-port synchronous RAM wrapper (one write port, one read port, one clock).
// Function: DEPTH words of WIDTH bits; wr_en_i writes wr_data_i at wr_addr_i, rd_en_i reads
//   rd_addr_i, both in the same cycle if needed. Arrays of up to 4,096 bits are a flop
//   array. With IDN_ASAP7_MACROS defined, larger arrays are tiled from the ASAP7 two-port
//   register-file macro that covers WIDTH x DEPTH in the smallest area.
// Latency: rd_data_o is valid the cycle after a read; undefined after a cycle without a
//   read, and when the word read is written in the same cycle (the simulation model drives
//   X in both cases).
// Handshakes: none.
module idn_ram_tp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Write port
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    // Read port
    input  logic             rd_en_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);

  if ((WIDTH < 1) || (DEPTH < 2)) begin : g_check_size
    $error("idn_ram_tp: WIDTH must be at least 1 and DEPTH at least 2");
  end

`ifdef IDN_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > idn_ram_pkg::IDN_RAM_FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO = idn_ram_pkg::idn_ram_pick(1'b1, WIDTH, DEPTH);
    localparam int unsigned MW = idn_ram_pkg::idn_tp_width(MACRO);
    localparam int unsigned MD = idn_ram_pkg::idn_tp_depth(MACRO);
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned NCOL = idn_ram_pkg::idn_ceil_div(WIDTH, MW);
    localparam int unsigned NROW = idn_ram_pkg::idn_ceil_div(DEPTH, MD);
    localparam int unsigned ROW_W = (NROW > 1) ? $clog2(NROW) : 1;
    localparam int unsigned FULL_AW = MAW + ROW_W;

    logic [FULL_AW-1:0]              wr_addr_full;
    logic [FULL_AW-1:0]              rd_addr_full;
    logic [  ROW_W-1:0]              wr_row;
    logic [  ROW_W-1:0]              rd_row;
    logic [  ROW_W-1:0]              rd_row_q;
    logic [NCOL*MW-1:0]              wr_data_pad;
    logic [   NROW-1:0][NCOL*MW-1:0] rd_data_row;

    assign wr_addr_full = FULL_AW'(wr_addr_i);
    assign rd_addr_full = FULL_AW'(rd_addr_i);
    assign wr_row       = (NROW > 1) ? wr_addr_full[FULL_AW-1:MAW] : '0;
    assign rd_row       = (NROW > 1) ? rd_addr_full[FULL_AW-1:MAW] : '0;
    assign wr_data_pad  = (NCOL * MW)'(wr_data_i);

    for (genvar r = 0; r < NROW; r++) begin : g_row
      for (genvar c = 0; c < NCOL; c++) begin : g_col
        idn_ram_tp_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk_i    (clk_i),
            .wr_en_i  (wr_en_i && (wr_row == ROW_W'(r))),
            .wr_addr_i(wr_addr_full[MAW-1:0]),
            .wr_data_i(wr_data_pad[c*MW+:MW]),
            .rd_en_i  (rd_en_i && (rd_row == ROW_W'(r))),
            .rd_addr_i(rd_addr_full[MAW-1:0]),
            .rd_data_o(rd_data_row[r][c*MW+:MW])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = rd_data_row[rd_row_q][WIDTH-1:0];

  end else begin : g_array
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

`ifndef SYNTHESIS
    // Model the macro: read data is only defined after a read of a word not being written.
    always_ff @(posedge clk_i) begin
      if (rd_en_i && !(wr_en_i && (wr_addr_i == rd_addr_i))) begin
        rd_data_q <= mem_q[rd_addr_i];
      end else begin
        rd_data_q <= 'x;
      end
    end
`else
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end
`endif

    assign rd_data_o = rd_data_q;
  end

`ifndef SYNTHESIS
  // The requesters reset asynchronously; in simulation from a random power-up state the
  // first clock edge can come before any reset edge, so the checks start after it.
  logic chk_en_q;
  initial chk_en_q = 1'b0;
  always @(posedge clk_i) chk_en_q <= 1'b1;
  a_wr_addr_range :
  assert property (@(posedge clk_i) disable iff (!chk_en_q) wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  else $error("idn_ram_tp: write address %0d out of range", wr_addr_i);
  a_rd_addr_range :
  assert property (@(posedge clk_i) disable iff (!chk_en_q) rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  else $error("idn_ram_tp: read address %0d out of range", rd_addr_i);
`endif

endmodule
