// idn_axi_rresp: read ID table and read data routing of the AXI master.
// Function: a table per read ID records the owning client, its context, the beat index of
//   the next beat within the client's request and the request's record. A record per
//   request (allocated at acceptance) counts the beats not yet delivered. Each R beat is
//   registered, looked up by ID and pushed into its client's output FIFO as a mem_rdat_t
//   (beat index, err on SLVERR/DECERR, last when it is the request's final beat to be
//   delivered); RLAST returns the ID to the pool. The bursts of a split request use
//   distinct IDs, so the slave may answer them out of order: beats keep their order within
//   a burst, the beat index is always exact, and last marks the completion of the request.
// Latency: R beat to client output 2 cycles; one beat per cycle sustained per client.
// Handshakes: R valid/ready with r_ready_o from registered state only; client outputs
//   valid/ready from two-entry FIFOs; iss_i (table write) and free_o are pulses.
module idn_axi_rresp #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               mem_rdat_t = logic,
    parameter  int unsigned       N          = 2,
    parameter  int unsigned       NID        = 32,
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
    // Burst issue report (table write)
    input  logic                                iss_i,
    input  logic      [                IDW-1:0] iss_id_i,
    input  logic      [              CLI_W-1:0] iss_cli_i,
    input  logic      [idn_pkg::IDN_MCTX_W-1:0] iss_ctx_i,
    input  logic      [                 BW-1:0] iss_off_i,
    input  logic                                iss_first_i,
    input  logic      [                 BW-1:0] iss_rem_i,
    input  logic      [              REC_W-1:0] iss_rec_i,
    // AXI R channel
    input  logic      [                IDW-1:0] r_id_i,
    input  logic      [         CFG.AXI_DW-1:0] r_data_i,
    input  logic      [                    1:0] r_resp_i,
    input  logic                                r_last_i,
    input  logic                                r_valid_i,
    output logic                                r_ready_o,
    // ID return to the pool
    output logic                                free_o,
    output logic      [                IDW-1:0] free_id_o,
    // Clients
    output mem_rdat_t [                  N-1:0] dat_o,
    output logic      [                  N-1:0] dat_valid_o,
    input  logic      [                  N-1:0] dat_ready_i
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FCNT_W = $clog2(FIFO_DEPTH + 1);

  // ID table
  logic      [       NID-1:0][              CLI_W-1:0] tab_cli_q;
  logic      [       NID-1:0][idn_pkg::IDN_MCTX_W-1:0] tab_ctx_q;
  logic      [       NID-1:0][                 BW-1:0] tab_beat_q;
  logic      [       NID-1:0][              REC_W-1:0] tab_rec_q;
  // Request records
  logic      [       NID-1:0]                          rec_free_q;
  logic      [       NID-1:0][                 BW-1:0] rec_left_q;  // beats not yet delivered
  logic                                                rec_empty;
  logic      [     REC_W-1:0]                          rq_rec;
  logic                                                rq_done;
  logic      [       NID-1:0]                          busy_q;  // checking only: ID outstanding

  // Registered R beat
  logic                                                rq_valid_q;
  logic      [       IDW-1:0]                          rq_id_q;
  logic      [CFG.AXI_DW-1:0]                          rq_data_q;
  logic                                                rq_err_q;  // SLVERR or DECERR
  logic                                                rq_last_q;

  logic      [     CLI_W-1:0]                          rq_cli;
  logic      [         N-1:0]                          fifo_ready;
  logic                                                adv;
  mem_rdat_t                                           beat;
  logic      [         N-1:0][             FCNT_W-1:0] unused_cnt;

  assign rq_cli    = tab_cli_q[rq_id_q];
  assign adv       = rq_valid_q && fifo_ready[rq_cli];
  assign r_ready_o = !rq_valid_q || adv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
    end else if (r_ready_o) begin
      rq_valid_q <= r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_ready_o && r_valid_i) begin
      rq_id_q   <= r_id_i;
      rq_data_q <= r_data_i;
      rq_err_q  <= r_resp_i[1];
      rq_last_q <= r_last_i;
    end
  end

  // Table: written at issue, beat index advanced per routed beat. An ID is reissued only
  // after its RLAST freed it, so a write and an advance never hit one entry together.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NID; i++) begin
      if (iss_i && (32'(iss_id_i) == i)) begin
        tab_cli_q[i]  <= iss_cli_i;
        tab_ctx_q[i]  <= iss_ctx_i;
        tab_beat_q[i] <= iss_off_i;
        tab_rec_q[i]  <= iss_rec_i;
      end else if (adv && (32'(rq_id_q) == i)) begin
        tab_beat_q[i] <= tab_beat_q[i] + BW'(1);
      end
    end
  end

  always_comb begin
    beat      = '0;
    beat.data = rq_data_q;
    beat.ctx  = tab_ctx_q[rq_id_q];
    beat.beat = tab_beat_q[rq_id_q];
    beat.last = rq_done;
    beat.err  = rq_err_q;
  end

  assign free_o = adv && rq_last_q;

  // ---------------------------------------------------------------------------------------
  // Request records: the beat count of the request is loaded at its first burst (all of it
  // is then still to issue) and counted down per delivered beat.
  // ---------------------------------------------------------------------------------------
  idn_lzc #(
      .WIDTH       (NID),
      .MODE_LEADING(1'b0)
  ) u_rec_ffs (
      .in_i   (rec_free_q),
      .cnt_o  (rec_o),
      .empty_o(rec_empty)
  );
  assign rec_ok_o = !rec_empty;
  assign rq_rec   = tab_rec_q[rq_id_q];
  assign rq_done  = (rec_left_q[rq_rec] == BW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_free_q <= '1;
    end else begin
      for (int unsigned i = 0; i < NID; i++) begin
        if (acc_i && (32'(rec_o) == i)) begin
          rec_free_q[i] <= 1'b0;
        end else if (adv && rq_done && (32'(rq_rec) == i)) begin
          rec_free_q[i] <= 1'b1;
        end
      end
    end
  end

  // A first burst and a beat of the same record never meet: beats follow the first burst.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NID; i++) begin
      if (iss_i && iss_first_i && (32'(iss_rec_i) == i)) begin
        rec_left_q[i] <= iss_rem_i;
      end else if (adv && (32'(rq_rec) == i)) begin
        rec_left_q[i] <= rec_left_q[i] - BW'(1);
      end
    end
  end
  assign free_id_o = rq_id_q;

  for (genvar c = 0; c < N; c++) begin : g_cli
    idn_fifo #(
        .T    (mem_rdat_t),
        .DEPTH(FIFO_DEPTH)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (adv && (rq_cli == CLI_W'(c))),
        .in_ready_o (fifo_ready[c]),
        .in_data_i  (beat),
        .out_valid_o(dat_valid_o[c]),
        .out_ready_i(dat_ready_i[c]),
        .out_data_o (dat_o[c]),
        .count_o    (unused_cnt[c])
    );
  end

  // Outstanding IDs, kept for the checks below.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NID; i++) begin
        if (iss_i && (32'(iss_id_i) == i)) begin
          busy_q[i] <= 1'b1;
        end else if (free_o && (32'(free_id_o) == i)) begin
          busy_q[i] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i && !r_ready_o |=> r_valid_i && $stable(
      r_id_i
  ) && $stable(
      r_data_i
  ) && $stable(
      r_resp_i
  ) && $stable(
      r_last_i
  ));
  // R beats only for outstanding IDs of this pool.
  a_r_id_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rq_valid_q |-> (32'(rq_id_q) < NID) && busy_q[rq_id_q]);
  a_iss_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_i |-> !busy_q[iss_id_i]);
  a_acc_rec_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_i |-> !rec_empty);
  a_rec_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rq_valid_q |-> !rec_free_q[rq_rec] && (rec_left_q[rq_rec] != '0));
  // The request's final beat is the last beat of one of its bursts.
  a_done_on_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv && rq_done |-> rq_last_q);
  // Client outputs hold valid and data until taken.
  for (genvar c = 0; c < N; c++) begin : g_dat_chk
    a_dat_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_valid_o[c] && !dat_ready_i[c] |=> dat_valid_o[c] && $stable(
        dat_o[c]
    ));
  end
  a_r_cli_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_valid_q |-> 32'(rq_cli) < N);
`endif

endmodule
