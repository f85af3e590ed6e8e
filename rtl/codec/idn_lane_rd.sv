// idn_lane_rd: buffer client port of one codec lane: word reads, spare-word writes, word
//   FIFO and the word-to-unit converter.
// Function: walks the jobs given on the read-job port and reads their words in order
//   (words 0 .. rd_job_words_i-1 of the slot), issuing a read only when the word FIFO has
//   room for its response (reservation counter: requests in the port, in flight and held).
//   Writes from the spare-word writer have priority on the port. The converter cuts the
//   FIFO head word into LANE_W-bit units, byte order reversed so that the first byte in
//   time sits in the top bits, and counts use_job_units_i units per job (first, last,
//   unit index), then drops the rest of the last word.
// Latency: request register to the port; response to unit out 1 cycle (the word FIFO falls
//   through when empty; unit stage register).
// Handshakes: buf_req valid/ready; buf_rsp valid only (fixed latency, in order); unit
//   valid/ready; job ports: valid with a done/ready pulse.
module idn_lane_rd #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    localparam int unsigned P = CFG.LANE_W,
    localparam int unsigned UNIT_W = 11
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Read job: the slot and the number of words to read
    input  logic                            rd_job_valid_i,
    input  idn_pkg::idn_slot_t              rd_job_slot_i,
    input  logic               [       7:0] rd_job_words_i,
    output logic                            rd_job_ready_o,   // last word of the job issued
    // Unit job: the number of units to deliver from the words of the job
    input  logic                            use_job_valid_i,
    input  logic               [UNIT_W-1:0] use_job_units_i,
    output logic                            use_job_done_o,   // last unit of the job taken
    // Unit stream
    output logic                            unit_valid_o,
    input  logic                            unit_ready_i,
    output logic               [     P-1:0] unit_o,
    output logic                            unit_first_o,
    output logic                            unit_last_o,
    output logic               [UNIT_W-1:0] unit_idx_o,
    // Spare-word writes
    input  logic                            wr_valid_i,
    output logic                            wr_ready_o,
    input  buf_req_t                        wr_req_i,
    input  logic                            wr_last_i,        // last spare word of a sector
    output logic                            wr_done_o,        // that word was taken by the buffer
    // Buffer client port
    output buf_req_t                        buf_req_o,
    output logic                            buf_req_valid_o,
    input  logic                            buf_req_ready_i,
    input  buf_rsp_t                        buf_rsp_i,
    input  logic                            buf_rsp_valid_i
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_lane_rd: illegal configuration");
  end

  localparam int unsigned DW = CFG.AXI_DW;
  localparam int unsigned BB = P / 8;  // bytes per unit
  localparam int unsigned UW = DW / P;  // units per word
  localparam int unsigned SL_W = (UW > 1) ? $clog2(UW) : 1;
  localparam int unsigned WF_DEPTH = 3;  // word FIFO entries: two words of read-ahead
  localparam int unsigned RESV_W = $clog2(WF_DEPTH + 1);
  localparam logic [RESV_W-1:0] RESV_MAX = RESV_W'(WF_DEPTH);
  localparam logic [SL_W-1:0] SL_LAST = SL_W'(UW - 1);

  typedef logic [DW-1:0] word_t;

  // ---------------------------------------------------------------------------------------
  // Request port: one registered request; writes first, reads against the reservation.
  // ---------------------------------------------------------------------------------------
  buf_req_t              req_q;
  logic                  req_v_q;
  logic                  req_last_q;
  logic                  port_free;
  logic                  rd_issue;
  logic                  wr_issue;
  logic     [       7:0] rd_word_q;
  logic     [RESV_W-1:0] resv_q;
  logic                  wf_pop;
  buf_req_t              rd_req;

  assign port_free = !req_v_q || buf_req_ready_i;
  assign wr_issue = port_free && wr_valid_i;
  assign rd_issue = port_free && !wr_valid_i && rd_job_valid_i && (resv_q != RESV_MAX);
  assign wr_ready_o = wr_issue;
  assign rd_job_ready_o = rd_issue && (rd_word_q == rd_job_words_i - 8'd1);

  always_comb begin
    rd_req      = '0;
    rd_req.we   = 1'b0;
    rd_req.slot = rd_job_slot_i;
    rd_req.word = rd_word_q[idn_pkg::IDN_BWORD_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_v_q    <= 1'b0;
      req_last_q <= 1'b0;
      rd_word_q  <= '0;
      resv_q    <= '0;
    end else begin
      if (port_free) begin
        req_v_q    <= wr_issue || rd_issue;
        req_last_q <= wr_issue && wr_last_i;
      end
      if (rd_issue) begin
        rd_word_q <= rd_job_ready_o ? 8'd0 : rd_word_q + 8'd1;
      end
      if (rd_issue != wf_pop) begin
        resv_q <= rd_issue ? resv_q + RESV_W'(1) : resv_q - RESV_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_issue) begin
      req_q <= wr_req_i;
    end else if (rd_issue) begin
      req_q <= rd_req;
    end
  end

  assign wr_done_o       = req_v_q && buf_req_ready_i && req_last_q;
  assign buf_req_o       = req_q;
  assign buf_req_valid_o = req_v_q;

  // ---------------------------------------------------------------------------------------
  // Word FIFO: never full when a response arrives (reservation). Fall-through: a response
  // that finds the FIFO empty is cut into its first unit in the cycle it arrives, so the
  // first unit of a job follows its first response by one cycle (the unit stage).
  // ---------------------------------------------------------------------------------------
  logic wf_in_ready;
  logic wf_out_valid;
  word_t wf_out;
  logic [RESV_W-1:0] wf_count;

  idn_fifo #(
      .T           (word_t),
      .DEPTH       (WF_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (buf_rsp_valid_i),
      .in_ready_o (wf_in_ready),
      .in_data_i  (buf_rsp_i.rdata),
      .out_valid_o(wf_out_valid),
      .out_ready_i(wf_pop),
      .out_data_o (wf_out),
      .count_o    (wf_count)
  );

  // ---------------------------------------------------------------------------------------
  // Unit converter and unit stage register
  // ---------------------------------------------------------------------------------------
  logic [  SL_W-1:0] slice_q;
  logic [UNIT_W-1:0] ucnt_q;
  logic              unit_v_q;
  logic [     P-1:0] unit_q;
  logic              unit_first_q;
  logic              unit_last_q;
  logic [UNIT_W-1:0] unit_idx_q;
  logic              stage_free;
  logic              unit_load;
  logic              job_last;
  logic [     P-1:0] slice_unit;
  logic [    DW-1:0] head_shift;

  assign stage_free     = !unit_v_q || unit_ready_i;
  assign unit_load      = stage_free && wf_out_valid && use_job_valid_i;
  assign job_last       = (ucnt_q == use_job_units_i - UNIT_W'(1));
  assign wf_pop         = unit_load && ((slice_q == SL_LAST) || job_last);
  assign use_job_done_o = unit_load && job_last;

  // Byte q of the unit (q-th in time) is word byte slice*BB + q and sits at [P-1-8q -: 8].
  assign head_shift     = wf_out >> (P * slice_q);
  always_comb begin
    for (int q = 0; q < BB; q++) begin
      slice_unit[P-1-8*q-:8] = head_shift[8*q+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_v_q <= 1'b0;
      slice_q  <= '0;
      ucnt_q   <= '0;
    end else begin
      if (stage_free) begin
        unit_v_q <= unit_load;
      end
      if (unit_load) begin
        slice_q <= (job_last || (slice_q == SL_LAST)) ? '0 : slice_q + SL_W'(1);
        ucnt_q  <= job_last ? '0 : ucnt_q + UNIT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (unit_load) begin
      unit_q       <= slice_unit;
      unit_first_q <= (ucnt_q == '0);
      unit_last_q  <= job_last;
      unit_idx_q   <= ucnt_q;
    end
  end

  assign unit_valid_o = unit_v_q;
  assign unit_o       = unit_q;
  assign unit_first_o = unit_first_q;
  assign unit_last_o  = unit_last_q;
  assign unit_idx_o   = unit_idx_q;

`ifndef SYNTHESIS
  // A response always finds room: the reservation covers every word requested.
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rsp_valid_i |-> wf_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wf_count <= resv_q);
  // Request port: valid holds and the request stays stable until ready.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buf_req_valid_o && !buf_req_ready_i |=> buf_req_valid_o && $stable(
      buf_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   unit_valid_o && !unit_ready_i |=> unit_valid_o && $stable(
      unit_o
  ));
`endif

endmodule
