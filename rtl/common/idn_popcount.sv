// idn_popcount: population count (number of set bits).
// Function: cnt_o is the number of ones in in_i, built as a balanced adder tree (the two
//   halves are counted by instances of this module and added). Combinational.
// Latency: 0 cycles; depth about log2(WIDTH) small adders. Handshakes: none.
module idn_popcount #(
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned CNT_W = $clog2(WIDTH + 1)
) (
    input  logic [WIDTH-1:0] in_i,
    output logic [CNT_W-1:0] cnt_o
);

  if (WIDTH < 1) begin : g_check_width
    $error("idn_popcount: WIDTH must be at least 1");
  end

  if (WIDTH == 1) begin : g_leaf
    assign cnt_o = in_i;
  end else begin : g_tree
    localparam int unsigned LO_W = WIDTH / 2;
    localparam int unsigned HI_W = WIDTH - LO_W;
    localparam int unsigned LO_CNT_W = $clog2(LO_W + 1);
    localparam int unsigned HI_CNT_W = $clog2(HI_W + 1);

    logic [LO_CNT_W-1:0] cnt_lo;
    logic [HI_CNT_W-1:0] cnt_hi;

    idn_popcount #(
        .WIDTH(LO_W)
    ) u_lo (
        .in_i (in_i[LO_W-1:0]),
        .cnt_o(cnt_lo)
    );

    idn_popcount #(
        .WIDTH(HI_W)
    ) u_hi (
        .in_i (in_i[WIDTH-1:LO_W]),
        .cnt_o(cnt_hi)
    );

    assign cnt_o = CNT_W'(cnt_lo) + CNT_W'(cnt_hi);
  end

endmodule
