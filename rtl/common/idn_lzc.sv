// idn_lzc: leading or trailing zero count, priority encoder to an index.
// Function: MODE_LEADING = 0: cnt_o is the number of zeros below the lowest set bit, i.e.
//   the index of the first set bit from bit 0 (find first set). MODE_LEADING = 1: cnt_o is
//   the number of zeros above the highest set bit (WIDTH - 1 - its index). empty_o is high
//   when in_i is zero; cnt_o is then zero. Combinational.
// Latency: 0 cycles. Handshakes: none.
module idn_lzc #(
    parameter  int unsigned WIDTH        = 8,
    parameter  bit          MODE_LEADING = 1'b0,
    localparam int unsigned CNT_W        = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] in_i,
    output logic [CNT_W-1:0] cnt_o,
    output logic             empty_o
);

  if (WIDTH < 1) begin : g_check_width
    $error("idn_lzc: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] in_ordered;  // bit 0 is the bit searched first

  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      in_ordered[i] = MODE_LEADING ? in_i[WIDTH-1-i] : in_i[i];
    end
  end

  // Scanning from the far end, the last set bit seen is the first one in search order.
  always_comb begin
    cnt_o = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (in_ordered[i]) begin
        cnt_o = CNT_W'(i);
      end
    end
  end

  assign empty_o = (in_i == '0);

endmodule
