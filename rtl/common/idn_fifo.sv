// idn_fifo: synchronous first-in first-out buffer.
// Function: holds up to DEPTH entries of type T (DEPTH >= 1, any integer). USE_RAM = 0 keeps
//   the entries in flops. USE_RAM = 1 keeps them in an idn_ram_tp two-port RAM followed by a
//   two-entry flop output stage that reads ahead, so the output is registered like the
//   flop variant and sustains one pop per cycle; an entry bypasses the RAM when the RAM
//   holds nothing and the output stage has room. count_o counts every entry held.
// Latency: push to out_valid_o 1 cycle (flops, and RAM with bypass), 0 cycles with
//   FALL_THROUGH = 1 when empty (flops only), 3 cycles through the RAM.
// Handshakes: valid/ready on both sides. in_ready_o and out_valid_o (FALL_THROUGH = 0)
//   depend only on state, never on the other side in the same cycle: a full FIFO does not
//   accept a push in the cycle it is popped. Throughput one push and one pop per cycle.
module idn_fifo #(
    parameter  type         T            = logic,
    parameter  int unsigned DEPTH        = 2,
    parameter  bit          FALL_THROUGH = 1'b0,
    parameter  bit          USE_RAM      = 1'b0,
    localparam int unsigned CNT_W        = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Input (push) side
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  T                 in_data_i,
    // Output (pop) side
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output T                 out_data_o,
    // Entries held
    output logic [CNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);
  localparam int unsigned OUT_DEPTH = 2;  // RAM variant: read-ahead output stage

  if (DEPTH < 1) begin : g_check_depth
    $error("idn_fifo: DEPTH must be at least 1");
  end
  if (USE_RAM && (FALL_THROUGH || (DEPTH < 2))) begin : g_check_ram
    $error("idn_fifo: USE_RAM needs FALL_THROUGH = 0 and DEPTH >= 2");
  end

  logic             push;
  logic             pop;
  logic [CNT_W-1:0] count_q;

  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign count_o    = count_q;

  // Registered state only: no path from out_ready_i to in_ready_o.
  assign in_ready_o = (count_q != FULL_CNT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + CNT_W'(1) : count_q - CNT_W'(1);
    end
  end

  if (!USE_RAM) begin : g_flop
    // -------------------------------------------------------------------------------------
    // Flop storage: circular buffer, pointers wrap at DEPTH.
    // -------------------------------------------------------------------------------------
    T                 mem_q                                                         [DEPTH];
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;
    logic             empty;
    logic             bypass;  // fall-through: an entry goes straight to the output
    logic             wr_en;
    logic             rd_en;

    assign empty = (count_q == '0);
    assign bypass = FALL_THROUGH && empty;
    assign wr_en = push && !(bypass && out_ready_i);
    assign rd_en = pop && !empty;

    assign out_valid_o = !empty || (FALL_THROUGH && in_valid_i);
    assign out_data_o = bypass ? in_data_i : mem_q[rd_ptr_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (wr_en) begin
          wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + PTR_W'(1);
        end
        if (rd_en) begin
          rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + PTR_W'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end

`ifndef SYNTHESIS
    a_no_read_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en |-> !empty);
`endif

  end else begin : g_ram
    // -------------------------------------------------------------------------------------
    // RAM storage with a read-ahead output stage. An entry is in exactly one place: the
    // RAM (ram_cnt_q), the RAM read in flight (rd_pend_q) or the output stage (out_cnt).
    // A RAM read is issued only when the output stage will have room for its data.
    // -------------------------------------------------------------------------------------
    localparam int unsigned W = $bits(T);
    localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

    logic [    PTR_W-1:0] wr_ptr_q;
    logic [    PTR_W-1:0] rd_ptr_q;
    logic [    CNT_W-1:0] ram_cnt_q;
    logic                 rd_pend_q;
    logic [OUT_CNT_W-1:0] out_cnt;
    logic                 out_in_ready;
    logic                 bypass;
    logic                 ram_wr;
    logic                 ram_rd;
    logic                 stage_valid;
    T                     stage_data;
    logic [        W-1:0] ram_rdata;

    // Bypass when nothing older is in the RAM or in flight.
    assign bypass = (ram_cnt_q == '0) && !rd_pend_q && out_in_ready;
    assign ram_wr = push && !bypass;
    // Room at arrival: out_cnt + rd_pend_q - pop entries remain, at most OUT_DEPTH - 1.
    assign ram_rd = (ram_cnt_q != '0) &&
        ((OUT_CNT_W + 1)'(out_cnt) + (OUT_CNT_W + 1)'(rd_pend_q) <=
         (OUT_CNT_W + 1)'(OUT_DEPTH - 1) + (OUT_CNT_W + 1)'(pop));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q  <= '0;
        rd_ptr_q  <= '0;
        ram_cnt_q <= '0;
        rd_pend_q <= 1'b0;
      end else begin
        if (ram_wr) begin
          wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + PTR_W'(1);
        end
        if (ram_rd) begin
          rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + PTR_W'(1);
        end
        if (ram_wr != ram_rd) begin
          ram_cnt_q <= ram_wr ? ram_cnt_q + CNT_W'(1) : ram_cnt_q - CNT_W'(1);
        end
        rd_pend_q <= ram_rd;
      end
    end

    idn_ram_tp #(
        .WIDTH(W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(in_data_i),
        .rd_en_i  (ram_rd),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(ram_rdata)
    );

    // Output stage input: RAM read data, or the bypassed entry (never both).
    assign stage_valid = rd_pend_q || (push && bypass);
    assign stage_data  = rd_pend_q ? T'(ram_rdata) : in_data_i;

    idn_fifo #(
        .T           (T),
        .DEPTH       (OUT_DEPTH),
        .FALL_THROUGH(1'b0),
        .USE_RAM     (1'b0)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_valid),
        .in_ready_o (out_in_ready),
        .in_data_i  (stage_data),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data_o),
        .count_o    (out_cnt)
    );

`ifndef SYNTHESIS
    a_stage_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid |-> out_in_ready);
    a_stage_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_pend_q && push && bypass));
    a_ram_cnt_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_cnt_q <= count_q);
`endif

  end

`ifndef SYNTHESIS
  a_count_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);
  // A push is only accepted below DEPTH entries.
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (count_q < FULL_CNT));
  // A pop is only possible with an entry held (or passing through when FALL_THROUGH).
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> (count_q != '0) || (FALL_THROUGH && push));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ));
`endif

endmodule
