// idn_axi_wpath: write data ordering and write response collection of the AXI master.
// Function: every issued write burst enters a write-order FIFO (client, beats); W beats
//   are taken from the client at the FIFO head, in burst order, with WLAST on the last beat
//   of each burst. A write request owns a record (client, context, bursts outstanding, all
//   bursts issued, error) from acceptance to its last write response; each burst's ID
//   points at the record. B responses are registered, decrement the record and return the
//   ID; when the last burst of a request has answered, one mem_wrsp_t (err = OR of
//   SLVERR/DECERR) goes to the client's response FIFO and the record is freed.
// Latency: W beat client to AXI 1 cycle (one beat per cycle); B to client response 2 cycles.
// Handshakes: client data and responses valid/ready; AXI W registered valid/ready; B
//   ready from registered state and FIFO room; iss_i and acc_i are pulses.
module idn_axi_wpath #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               mem_wdat_t = logic,
    parameter  type               mem_wrsp_t = logic,
    parameter  int unsigned       N          = 2,
    parameter  int unsigned       NID        = 16,
    localparam int unsigned       CLI_W      = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned       IDW        = CFG.AXI_IDW,
    localparam int unsigned       BW         = idn_pkg::IDN_MBEATS_W,
    localparam int unsigned       REC_W      = (NID > 1) ? $clog2(NID) : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Record allocation at request acceptance
    output logic      [              REC_W-1:0] rec_o,
    output logic                                rec_ok_o,
    input  logic                                acc_i,
    // Burst issue report
    output logic                                iss_en_o,
    input  logic                                iss_i,
    input  logic      [                IDW-1:0] iss_id_i,
    input  logic      [              CLI_W-1:0] iss_cli_i,
    input  logic      [idn_pkg::IDN_MCTX_W-1:0] iss_ctx_i,
    input  logic      [                 BW-1:0] iss_beats_i,
    input  logic                                iss_first_i,
    input  logic                                iss_last_i,
    input  logic      [              REC_W-1:0] iss_rec_i,
    // Client write data and responses
    input  mem_wdat_t [                  N-1:0] dat_i,
    input  logic      [                  N-1:0] dat_valid_i,
    output logic      [                  N-1:0] dat_ready_o,
    output mem_wrsp_t [                  N-1:0] rsp_o,
    output logic      [                  N-1:0] rsp_valid_o,
    input  logic      [                  N-1:0] rsp_ready_i,
    // AXI W channel (registered)
    output logic      [         CFG.AXI_DW-1:0] w_data_o,
    output logic      [       CFG.AXI_DW/8-1:0] w_strb_o,
    output logic                                w_last_o,
    output logic                                w_valid_o,
    input  logic                                w_ready_i,
    // AXI B channel
    input  logic      [                IDW-1:0] b_id_i,
    input  logic      [                    1:0] b_resp_i,
    input  logic                                b_valid_i,
    output logic                                b_ready_o,
    // ID return to the pool
    output logic                                free_o,
    output logic      [                IDW-1:0] free_id_o
);

  localparam int unsigned OUT_W = $clog2(NID + 1);
  localparam int unsigned RSP_DEPTH = 2;
  localparam int unsigned IDX_W = (NID > 1) ? $clog2(NID) : 1;  // ID table index

  typedef struct packed {
    logic [CLI_W-1:0] cli;
    logic [BW-1:0]    beats;
    logic             last;   // last burst of the request
  } word_t;

  // ---------------------------------------------------------------------------------------
  // Write-order FIFO and W multiplexer
  // ---------------------------------------------------------------------------------------
  word_t ord_in;
  word_t ord_head;
  logic ord_valid;
  logic ord_ready;
  logic ord_pop;
  logic [BW-1:0] wcnt_q;  // beats of the head burst already sent
  logic w_load;
  logic w_free;
  logic w_beat_last;
  mem_wdat_t w_src;
  logic [$clog2(NID + 1)-1:0] unused_ord_cnt;
  logic [N-1:0][$clog2(RSP_DEPTH + 1)-1:0] unused_rsp_cnt;

  assign ord_in   = '{cli: iss_cli_i, beats: iss_beats_i, last: iss_last_i};
  assign iss_en_o = ord_ready;

  idn_fifo #(
      .T    (word_t),
      .DEPTH(NID)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (iss_i),
      .in_ready_o (ord_ready),
      .in_data_i  (ord_in),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_pop),
      .out_data_o (ord_head),
      .count_o    (unused_ord_cnt)
  );

  assign w_free      = !w_valid_o || w_ready_i;
  assign w_src       = dat_i[ord_head.cli];
  assign w_load      = ord_valid && dat_valid_i[ord_head.cli] && w_free;
  assign w_beat_last = (wcnt_q == ord_head.beats - BW'(1));
  assign ord_pop     = w_load && w_beat_last;

  always_comb begin
    dat_ready_o = '0;
    dat_ready_o[ord_head.cli] = ord_valid && w_free;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wcnt_q    <= '0;
      w_valid_o <= 1'b0;
    end else begin
      if (w_load) begin
        wcnt_q <= w_beat_last ? '0 : wcnt_q + BW'(1);
      end
      if (w_free) begin
        w_valid_o <= w_load;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_o <= w_src.data;
      w_strb_o <= w_src.strb;
      w_last_o <= w_beat_last;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request records
  // ---------------------------------------------------------------------------------------
  logic [NID-1:0]                          rec_free_q;
  logic [NID-1:0][              CLI_W-1:0] rec_cli_q;
  logic [NID-1:0][idn_pkg::IDN_MCTX_W-1:0] rec_ctx_q;
  logic [NID-1:0][              OUT_W-1:0] rec_out_q;  // bursts issued, not answered
  logic [NID-1:0]                          rec_all_q;  // last burst issued
  logic [NID-1:0]                          rec_err_q;
  logic [NID-1:0][              REC_W-1:0] id_rec_q;  // record of each write ID
  logic                                    rec_empty;

  idn_lzc #(
      .WIDTH       (NID),
      .MODE_LEADING(1'b0)
  ) u_rec_ffs (
      .in_i   (rec_free_q),
      .cnt_o  (rec_o),
      .empty_o(rec_empty)
  );
  assign rec_ok_o = !rec_empty;

  // ---------------------------------------------------------------------------------------
  // B responses: registered, then applied to the record of the ID
  // ---------------------------------------------------------------------------------------
  logic                  bq_valid_q;
  logic      [  IDW-1:0] bq_id_q;
  logic                  bq_err_q;
  logic      [REC_W-1:0] b_rec;
  logic                  b_done;  // the request's last outstanding burst answered
  logic                  b_adv;
  logic      [    N-1:0] rsp_ready;
  mem_wrsp_t             rsp_word;
  logic                  iss_same;  // a burst of the same record issues in this cycle

  assign b_rec    = id_rec_q[bq_id_q[IDX_W-1:0]];
  assign iss_same = iss_i && !iss_first_i && (iss_rec_i == b_rec);
  // With a same-record issue in this cycle the count does not reach zero.
  assign b_done   = rec_all_q[b_rec] && (rec_out_q[b_rec] == OUT_W'(1)) && !iss_same;
  assign b_adv    = bq_valid_q && (!b_done || rsp_ready[rec_cli_q[b_rec]]);
  assign b_ready_o = !bq_valid_q || b_adv;
  assign free_o    = b_adv;
  assign free_id_o = bq_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_valid_q <= 1'b0;
    end else if (b_ready_o) begin
      bq_valid_q <= b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_ready_o && b_valid_i) begin
      bq_id_q  <= b_id_i;
      bq_err_q <= b_resp_i[1];  // SLVERR or DECERR
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NID; i++) begin
      if (iss_i && (32'(iss_id_i) == i)) begin
        id_rec_q[i] <= iss_rec_i;
      end
    end
  end

  logic [NID-1:0] rec_inc;  // a burst of the record issues
  logic [NID-1:0] rec_dec;  // a B of the record is applied

  always_comb begin
    for (int unsigned i = 0; i < NID; i++) begin
      rec_inc[i] = iss_i && (32'(iss_rec_i) == i);
      rec_dec[i] = b_adv && (32'(b_rec) == i);
    end
  end

  // Record state: allocated at acceptance, counted up per issued burst and down per B.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_free_q <= '1;
      rec_out_q  <= '0;
      rec_all_q  <= '0;
      rec_err_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NID; i++) begin
        if (acc_i && (32'(rec_o) == i)) begin
          rec_free_q[i] <= 1'b0;
        end else if (rec_dec[i] && b_done) begin
          rec_free_q[i] <= 1'b1;
        end
        if (rec_inc[i] && iss_first_i) begin
          rec_out_q[i] <= OUT_W'(1);
          rec_all_q[i] <= iss_last_i;
          rec_err_q[i] <= 1'b0;
        end else begin
          if (rec_inc[i] != rec_dec[i]) begin
            rec_out_q[i] <= rec_inc[i] ? rec_out_q[i] + OUT_W'(1) : rec_out_q[i] - OUT_W'(1);
          end
          if (rec_inc[i] && iss_last_i) begin
            rec_all_q[i] <= 1'b1;
          end
          if (rec_dec[i] && bq_err_q) begin
            rec_err_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NID; i++) begin
      if (iss_i && iss_first_i && (32'(iss_rec_i) == i)) begin
        rec_cli_q[i] <= iss_cli_i;
        rec_ctx_q[i] <= iss_ctx_i;
      end
    end
  end

  always_comb begin
    rsp_word     = '0;
    rsp_word.ctx = rec_ctx_q[b_rec];
    rsp_word.err = rec_err_q[b_rec] || bq_err_q;
  end

  for (genvar c = 0; c < N; c++) begin : g_rsp
    idn_fifo #(
        .T    (mem_wrsp_t),
        .DEPTH(RSP_DEPTH)
    ) u_rsp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (b_adv && b_done && (rec_cli_q[b_rec] == CLI_W'(c))),
        .in_ready_o (rsp_ready[c]),
        .in_data_i  (rsp_word),
        .out_valid_o(rsp_valid_o[c]),
        .out_ready_i(rsp_ready_i[c]),
        .out_data_o (rsp_o[c]),
        .count_o    (unused_rsp_cnt[c])
    );
  end

`ifndef SYNTHESIS
  logic [(1 << IDW)-1:0] id_busy_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < (1 << IDW); i++) begin
        if (iss_i && (32'(iss_id_i) == i)) begin
          id_busy_q[i] <= 1'b1;
        end else if (free_o && (32'(free_id_o) == i)) begin
          id_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  for (genvar c = 0; c < N; c++) begin : g_chk
    a_dat_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_valid_i[c] && !dat_ready_o[c] |=> dat_valid_i[c] && $stable(
        dat_i[c]
    ));
    // Write responses hold valid and payload until taken.
    a_rsp_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o[c] && !rsp_ready_i[c] |=> rsp_valid_o[c] && $stable(
        rsp_o[c]
    ));
  end
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=>
      w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_strb_o
  ) && $stable(
      w_last_o
  ));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i && !b_ready_o |=> b_valid_i && $stable(
      b_id_i
  ) && $stable(
      b_resp_i
  ));
  // The client marks the last beat of its request exactly where the last burst ends.
  a_client_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_load |-> (w_src.last == (w_beat_last && ord_head.last)));
  a_iss_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_i |-> ord_ready);
  a_b_id_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bq_valid_q |-> (32'(bq_id_q) < NID) && id_busy_q[bq_id_q]);
  a_b_rec_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bq_valid_q |-> !rec_free_q[b_rec] && (rec_out_q[b_rec] != '0));
  a_acc_rec_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_i |-> !rec_empty);
`endif

endmodule
