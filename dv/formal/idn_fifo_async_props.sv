// idn_fifo_async_props: formal wrapper of idn_fifo_async (flop storage).
// Function: both clocks are free inputs of the solver's global step (SymbiYosys multiclock):
//   in each step either clock, both or neither may rise, so every interleaving and ratio of
//   the domains is covered, simultaneous edges included. The synchronizers are ideal flop
//   chains; a sample taken while a Gray pointer changes one bit gives the old or the new
//   pointer, which the one-bit-step assertions make safe. Both resets are asserted in the
//   first step only. Free write valid, data and read ready. Immediate assertions, checked
//   in every step (previous values registered in the pointer's own domain), and their SVA
//   in idn_fifo_async: Gray code of the binary pointers (a_wr_gray_code, a_rd_gray_code),
//   one bit per clock (a_wr_gray_step, a_rd_gray_step); occupancy within DEPTH (a_occ_max);
//   a push only below DEPTH entries, a pop only above zero (a_push_room, a_pop_avail);
//   levels against the synchronized far pointers (a_wr_level, a_rd_level); full and empty
//   are the compares with the far pointer seen at the last clock of their domain, so
//   computed from the far side's current pointer they are exact (a_wr_flag_exact,
//   a_rd_flag_exact) and never both set (a_not_full_and_empty). With a far pointer in flight
//   they are only pessimistic: the cover statements (idn_fifo_async_cover.sby) reach both
//   set, and full with no entry.
// Latency, handshakes: none (verification only).
module idn_fifo_async_props #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned STAGES = 2
) (
    input logic wr_clk_i,
    input logic rd_clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    input logic wr_data_i,
    input logic rd_ready_i
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PW = AW + 1;
  localparam logic [PW-1:0] FULL_XOR = PW'(3) << (PW - 2);

  logic wr_ready;
  logic rd_valid;
  logic rd_data;

  idn_fifo_async #(
      .T      (logic),
      .DEPTH  (DEPTH),
      .STAGES (STAGES),
      .USE_RAM(1'b0)
  ) u_dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rst_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  function automatic logic [PW-1:0] bin2gray(logic [PW-1:0] b);
    return b ^ (b >> 1);
  endfunction

  function automatic logic [PW-1:0] gray2bin(logic [PW-1:0] g);
    logic [PW-1:0] b;
    for (int i = PW - 1; i >= 0; i--) begin
      b[i] = (i == PW - 1) ? g[i] : (b[i+1] ^ g[i]);
    end
    return b;
  endfunction

  function automatic int unsigned ones(logic [PW-1:0] v);
    int unsigned n;
    n = 0;
    for (int i = 0; i < PW; i++) n += 32'(v[i]);
    return n;
  endfunction

  // Reset in the first step only (both resets together; the release in each domain is
  // immediate here, which covers any order of the two releases' first edges).
  logic init_q = 1'b1;
  (* gclk *)logic gclk;
  always @(posedge gclk) init_q <= 1'b0;
  always @(*) begin
    assume (rst_ni == !init_q);
  end

  // Previous pointers, per domain, and the far pointer each flag was computed from.
  logic [PW-1:0] wr_gray_prev_q;
  logic [PW-1:0] rd_gray_prev_q;
  logic [PW-1:0] wr_far_q;  // rd_gray_wsync at the last write clock
  logic [PW-1:0] rd_far_q;  // wr_gray_rsync at the last read clock

  always @(posedge wr_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_gray_prev_q <= '0;
      wr_far_q       <= '0;
    end else begin
      wr_gray_prev_q <= u_dut.wr_gray_q;
      wr_far_q       <= u_dut.rd_gray_wsync;
    end
  end

  always @(posedge rd_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_gray_prev_q <= '0;
      rd_far_q       <= '0;
    end else begin
      rd_gray_prev_q <= u_dut.rd_gray_q;
      rd_far_q       <= u_dut.wr_gray_rsync;
    end
  end

  logic [PW-1:0] occ;
  logic          wr_push;
  logic          rd_pop;
  logic          wr_exact;
  logic          rd_exact;
  assign occ      = u_dut.wr_bin_q - u_dut.rd_bin_q;
  assign wr_push  = wr_valid_i && wr_ready;
  assign rd_pop   = rd_valid && rd_ready_i;
  assign wr_exact = wr_far_q == u_dut.rd_gray_q;
  assign rd_exact = rd_far_q == u_dut.wr_gray_q;

  always @(*) begin
    if (rst_ni) begin
      // a_wr_gray_code, a_rd_gray_code
      assert ((u_dut.wr_gray_q == bin2gray(
          u_dut.wr_bin_q
      )) && (u_dut.rd_gray_q == bin2gray(
          u_dut.rd_bin_q
      )));
      // a_wr_gray_step, a_rd_gray_step
      assert (ones(u_dut.wr_gray_q ^ wr_gray_prev_q) <= 1);
      assert (ones(u_dut.rd_gray_q ^ rd_gray_prev_q) <= 1);
      // a_occ_max
      assert (occ <= PW'(DEPTH));
      // a_push_room, a_pop_avail
      assert (!wr_push || (occ < PW'(DEPTH)));
      assert (!rd_pop || (occ != '0));
      // a_wr_level, a_rd_level
      assert ((u_dut.wr_bin_q - gray2bin(u_dut.rd_gray_wsync)) <= PW'(DEPTH));
      assert ((gray2bin(u_dut.wr_gray_rsync) - u_dut.rd_bin_q) <= PW'(DEPTH));
      // The flags are the compares of the last clock of their domain ...
      assert (u_dut.wr_full_q == (u_dut.wr_gray_q == (wr_far_q ^ FULL_XOR)));
      assert (u_dut.rd_empty_q == (u_dut.rd_gray_q == rd_far_q));
      // ... so with the far side's current pointer they are exact (a_wr_flag_exact,
      // a_rd_flag_exact)
      assert (!wr_exact || (u_dut.wr_full_q == (occ == PW'(DEPTH))));
      assert (!rd_exact || (u_dut.rd_empty_q == (occ == '0)));
      // a_not_full_and_empty
      assert (!(wr_exact && rd_exact && u_dut.wr_full_q && u_dut.rd_empty_q));
      // Reachable (idn_fifo_async_cover.sby): both flags set with a far pointer in flight,
      // full with no entry left.
      cover (u_dut.wr_full_q && u_dut.rd_empty_q);
      cover (u_dut.wr_full_q && (occ == '0));
    end
  end

endmodule
