// idn_fifo_async: asynchronous (dual-clock) first-in first-out buffer.
// Function: DEPTH entries of type T (DEPTH a power of two, >= 2). Each side keeps a binary
//   and a Gray-coded pointer one bit wider than the address; the Gray pointers are
//   registered and cross through idn_sync (STAGES flops). Full and empty are computed from
//   the local next pointer and the synchronized far pointer and registered, so they are
//   pessimistic: full clears and empty clears STAGES + 1 cycles after the far side moves.
//   Storage: USE_RAM = 0, write-domain flops with a read multiplexer; USE_RAM = 1, an
//   idn_ram_2clk read every cycle at the next read pointer while the next state is not
//   empty, so its read register presents the head entry exactly when rd_valid_o rises.
//   An entry is stable from the time its write pointer update is seen by the read side.
// Latency: push to rd_valid_o STAGES + 2 rd_clk_i cycles (plus up to one of sampling),
//   with either storage; full and empty behave the same.
// Handshakes: valid/ready on both sides; wr_ready_o and rd_valid_o are registered.
//   Both resets must be asserted together (a one-sided reset loses or duplicates entries);
//   each is asynchronous, active low, and released synchronously in its own domain.
module idn_fifo_async #(
    parameter type         T       = logic,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned STAGES  = 2,
    parameter bit          USE_RAM = 1'b0
) (
    // Write domain
    input  logic wr_clk_i,
    input  logic wr_rst_ni,
    input  logic wr_valid_i,
    output logic wr_ready_o,
    input  T     wr_data_i,
    // Read domain
    input  logic rd_clk_i,
    input  logic rd_rst_ni,
    output logic rd_valid_o,
    input  logic rd_ready_i,
    output T     rd_data_o
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PW = AW + 1;  // pointer: address plus wrap bit
  // A full FIFO: write Gray pointer equals the read Gray pointer with the top two bits
  // inverted.
  localparam logic [PW-1:0] FULL_XOR = PW'(3) << (PW - 2);

  if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_check_depth
    $error("idn_fifo_async: DEPTH must be a power of two, at least 2");
  end

  function automatic logic [PW-1:0] bin2gray(logic [PW-1:0] b);
    return b ^ (b >> 1);
  endfunction


  // Write domain state
  logic [PW-1:0] wr_bin_q;
  logic [PW-1:0] wr_gray_q;
  logic [PW-1:0] wr_bin_next;
  logic [PW-1:0] wr_gray_next;
  logic [PW-1:0] rd_gray_wsync;  // read pointer in the write domain
  logic          wr_full_q;
  logic          wr_push;

  // Read domain state
  logic [PW-1:0] rd_bin_q;
  logic [PW-1:0] rd_gray_q;
  logic [PW-1:0] rd_bin_next;
  logic [PW-1:0] rd_gray_next;
  logic [PW-1:0] wr_gray_rsync;  // write pointer in the read domain
  logic          rd_empty_q;
  logic          rd_pop;

  // ---------------------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------------------
  assign wr_ready_o   = !wr_full_q;
  assign wr_push      = wr_valid_i && wr_ready_o;
  assign wr_bin_next  = wr_bin_q + PW'(wr_push);
  assign wr_gray_next = bin2gray(wr_bin_next);

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
      wr_full_q <= 1'b0;
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_gray_next;
      wr_full_q <= (wr_gray_next == (rd_gray_wsync ^ FULL_XOR));
    end
  end


  idn_sync #(
      .WIDTH (PW),
      .STAGES(STAGES)
  ) u_sync_rd_ptr (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_wsync)
  );

  // ---------------------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------------------
  assign rd_valid_o   = !rd_empty_q;
  assign rd_pop       = rd_valid_o && rd_ready_i;
  assign rd_bin_next  = rd_bin_q + PW'(rd_pop);
  assign rd_gray_next = bin2gray(rd_bin_next);

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q   <= '0;
      rd_gray_q  <= '0;
      rd_empty_q <= 1'b1;
    end else begin
      rd_bin_q   <= rd_bin_next;
      rd_gray_q  <= rd_gray_next;
      rd_empty_q <= (rd_gray_next == wr_gray_rsync);
    end
  end

  idn_sync #(
      .WIDTH (PW),
      .STAGES(STAGES)
  ) u_sync_wr_ptr (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_rsync)
  );

  // ---------------------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------------------
  if (USE_RAM) begin : g_ram
    logic rd_en;

    // The next cycle is not empty: read its head entry now. Without a pop the same word is
    // read again, so the output holds while stalled. The read address depends on
    // rd_ready_i in the same cycle (pointer increment and compare): that is the read
    // side's critical path.
    assign rd_en = (rd_gray_next != wr_gray_rsync);

    idn_ram_2clk #(
        .WIDTH($bits(T)),
        .DEPTH(DEPTH)
    ) u_ram (
        .wr_clk_i (wr_clk_i),
        .wr_en_i  (wr_push),
        .wr_addr_i(wr_bin_q[AW-1:0]),
        .wr_data_i(wr_data_i),
        .rd_clk_i (rd_clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_bin_next[AW-1:0]),
        .rd_data_o(rd_data_o)
    );
  end else begin : g_flop
    T mem_q[DEPTH];

    always_ff @(posedge wr_clk_i) begin
      if (wr_push) begin
        mem_q[wr_bin_q[AW-1:0]] <= wr_data_i;
      end
    end

    assign rd_data_o = mem_q[rd_bin_q[AW-1:0]];
  end

`ifndef SYNTHESIS
  function automatic logic [PW-1:0] gray2bin(logic [PW-1:0] g);
    logic [PW-1:0] b;
    for (int i = PW - 1; i >= 0; i--) begin
      b[i] = (i == PW - 1) ? g[i] : (b[i+1] ^ g[i]);
    end
    return b;
  endfunction

  // Each side sees at most DEPTH entries between its own and the synchronized far pointer:
  // no overflow on the write side, no underflow on the read side.
  a_wr_level :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) (wr_bin_q - gray2bin(
      rd_gray_wsync
  )) <= PW'(DEPTH));
  a_rd_level :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) (gray2bin(
      wr_gray_rsync
  ) - rd_bin_q) <= PW'(DEPTH));
  // Write side: no push when full; the writer holds valid and data until ready.
  a_wr_no_push_full :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_push |-> !wr_full_q);
  a_wr_stable :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_data_i
  ));
  // Gray pointers: the code of the binary pointer, at most one bit changes per clock of the
  // domain (what makes sampling it in the far domain safe).
  a_wr_gray_code :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_gray_q == bin2gray(wr_bin_q));
  a_rd_gray_code :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_gray_q == bin2gray(rd_bin_q));
  a_wr_gray_step :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1);
  a_rd_gray_step :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1);

  // Occupancy (write minus read binary pointer, sampled across the domains, exact in
  // simulation): at most DEPTH; a push only below DEPTH entries, a pop only above zero.
  logic          sva_rst_n;
  logic [PW-1:0] sva_occ;
  assign sva_rst_n = wr_rst_ni && rd_rst_ni;
  assign sva_occ   = wr_bin_q - rd_bin_q;
  a_occ_max :
  assert property (@(posedge wr_clk_i) disable iff (!sva_rst_n) sva_occ <= PW'(DEPTH));
  a_push_room :
  assert property (@(posedge wr_clk_i) disable iff (!sva_rst_n) wr_push |-> sva_occ < PW'(DEPTH));
  a_pop_avail :
  assert property (@(posedge rd_clk_i) disable iff (!sva_rst_n) rd_pop |-> sva_occ != '0);

  // Flags: full and empty are the compares with the far pointer seen at the last clock of
  // their domain; computed from the far side's current pointer they are exact (DEPTH and
  // zero entries), so never both set. With the far pointer in flight both are pessimistic.
  logic [PW-1:0] sva_wr_far_q;
  logic [PW-1:0] sva_rd_far_q;
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      sva_wr_far_q <= '0;
    end else begin
      sva_wr_far_q <= rd_gray_wsync;
    end
  end
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      sva_rd_far_q <= '0;
    end else begin
      sva_rd_far_q <= wr_gray_rsync;
    end
  end
  a_wr_flag_exact :
  assert property (@(posedge wr_clk_i) disable iff (!sva_rst_n)
    (sva_wr_far_q == rd_gray_q) |-> wr_full_q == (sva_occ == PW'(DEPTH)));
  a_rd_flag_exact :
  assert property (@(posedge rd_clk_i) disable iff (!sva_rst_n)
    (sva_rd_far_q == wr_gray_q) |-> rd_empty_q == (sva_occ == '0));
  a_not_full_and_empty :
  assert property (@(posedge wr_clk_i) disable iff (!sva_rst_n)
    (sva_wr_far_q == rd_gray_q) && (sva_rd_far_q == wr_gray_q) |-> !(wr_full_q && rd_empty_q));

  // Read side: no pop when empty; the output holds until it is taken.
  a_rd_no_pop_empty :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_pop |-> !rd_empty_q);
  a_rd_stable :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_data_o
  ));
`endif

endmodule
