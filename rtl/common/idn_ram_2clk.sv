// idn_ram_2clk: two-clock two-port synchronous RAM wrapper (write clock, read clock).
// Function: DEPTH words of WIDTH bits; wr_en_i writes wr_data_i at wr_addr_i on wr_clk_i,
//   rd_en_i reads rd_addr_i on rd_clk_i. The body is the technology-independent array,
//   one register per word in the write domain and a read register in the read domain;
//   an integrator maps it to a dual-clock two-port macro of the target library (the
//   ASAP7 platform has none, so the reference flow keeps it in flops).
// Latency: rd_data_o is valid the rd_clk_i cycle after a read; undefined after a read
//   cycle without a read, and when the word read was written after the previous rd_clk_i
//   edge (the write and the read overlap; the simulation model drives X in both cases).
//   The client keeps a word written at least one read cycle before it is read, as an
//   asynchronous FIFO does through its pointer synchronizers.
// Handshakes: none. No reset: the words and the read register hold data only.
module idn_ram_2clk #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Write port (write clock domain)
    input  logic             wr_clk_i,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    // Read port (read clock domain)
    input  logic             rd_clk_i,
    input  logic             rd_en_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);

  if ((WIDTH < 1) || (DEPTH < 2)) begin : g_check_size
    $fatal(1, "idn_ram_2clk: WIDTH must be at least 1 and DEPTH at least 2");
  end

  // One register per word with its own write enable (a packed array, so that synthesis
  // keeps flops instead of inferring a memory it cannot map).
  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [WIDTH-1:0]            rd_data_q;

  for (genvar i = 0; i < DEPTH; i++) begin : g_word
    always_ff @(posedge wr_clk_i) begin
      if (wr_en_i && (wr_addr_i == AW'(i))) begin
        mem_q[i] <= wr_data_i;
      end
    end
  end

  // The words cross into the read domain at the read register: the path from a word
  // register to rd_data_q is the crossing path (maximum delay of one read period, no hold
  // requirement across the domains); the client guarantees the word is stable then.
`ifndef SYNTHESIS
  // Model the macro: the read data is only defined after a read of a word that was not
  // written since the previous read clock edge.
  // Real variables start at 0.0: every word counts as written before the first edge.
  realtime wr_time[DEPTH];
  realtime rd_edge_q;

  always @(posedge wr_clk_i) begin
    if (wr_en_i && (32'(wr_addr_i) < DEPTH)) begin
      wr_time[wr_addr_i] <= $realtime;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_en_i && (32'(rd_addr_i) < DEPTH) && (wr_time[rd_addr_i] <= rd_edge_q)) begin
      rd_data_q <= mem_q[rd_addr_i];
    end else begin
      rd_data_q <= 'x;
    end
  end

  always @(posedge rd_clk_i) rd_edge_q <= $realtime;
`else
  always_ff @(posedge rd_clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end
`endif

  assign rd_data_o = rd_data_q;

`ifndef SYNTHESIS
  // The clients reset asynchronously; from a random power-up state the first clock edge
  // can come before any reset edge, so the checks start after it.
  logic wr_chk_en_q;
  logic rd_chk_en_q;
  initial wr_chk_en_q = 1'b0;
  initial rd_chk_en_q = 1'b0;
  always @(posedge wr_clk_i) wr_chk_en_q <= 1'b1;
  always @(posedge rd_clk_i) rd_chk_en_q <= 1'b1;
  a_wr_addr_range :
  assert property (@(posedge wr_clk_i) disable iff (!wr_chk_en_q)
    wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  else $error("idn_ram_2clk: write address %0d out of range", wr_addr_i);
  a_rd_addr_range :
  assert property (@(posedge rd_clk_i) disable iff (!rd_chk_en_q)
    rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  else $error("idn_ram_2clk: read address %0d out of range", rd_addr_i);
`endif

endmodule
