// idn_codec_disp: job dispatch of the codec.
// Function: a round-robin arbiter over the NUM_CH decode ports and the encode port takes
//   one job per cycle. A raw decode job is reported CLEAN with no corrected bit, a dropped
//   one (sector of an aborted read) DROPPED, a decode job whose zero count is at or below
//   the erased threshold ERASED, all at once through a small result FIFO and without a
//   lane, so an erased sector never reaches the solvers.
//   Every other job goes to a lane with room in its job queue, in this order: a lane with
//   no job given and not returned, a lane whose unit stream is empty, a lane whose read
//   side still reads its only job, a lane with a job queued behind the one in use (in both
//   the new job follows without a gap), any other; the lowest lane within a class. A
//   requester is considered only when its destination can take the job and its slot holds
//   no job of the codec (busy), so every grant is a transfer and no free lane waits behind
//   a blocked job.
// Latency: a job is passed to its lane or to the result FIFO in the cycle it is accepted;
//   a shortcut result is valid the next cycle.
// Handshakes: job ports valid/ready (ready may depend on valid); lane jobs valid/ready;
//   shortcut results valid/ready; acc_valid_o is a pulse per accepted job.
module idn_codec_disp #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Decode jobs from the channels, encode jobs from the DMA
    input  idn_pkg::idn_dec_job_t        [         CFG.NUM_CH-1:0] dec_job_i,
    input  logic                         [         CFG.NUM_CH-1:0] dec_job_valid_i,
    output logic                         [         CFG.NUM_CH-1:0] dec_job_ready_o,
    input  idn_pkg::idn_enc_job_t                                  enc_job_i,
    input  logic                                                   enc_job_valid_i,
    output logic                                                   enc_job_ready_o,
    // Erased threshold (register ERASED_THRESH) and slots holding a job
    input  logic                         [idn_pkg::IDN_ZCNT_W-1:0] erased_thresh_i,
    input  logic                         [    CFG.BUF_SECTORS-1:0] busy_i,
    // Lanes: one job bus, valid per lane; stream state (idle, reading its only job ahead,
    // a job queued behind the one in use);
    // a pulse per lane result (syndromes or encode done)
    output idn_codec_pkg::idn_lane_job_t                           lane_job_o,
    output logic                         [      CFG.NUM_LANES-1:0] lane_job_valid_o,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_job_ready_i,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_idle_i,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_ahead_i,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_deep_i,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_ret_i,
    // Raw and erased results
    output idn_pkg::idn_sec_res_t                                  sc_res_o,
    output logic                                                   sc_valid_o,
    input  logic                                                   sc_ready_i,
    // Accepted job (slot tracking)
    output logic                                                   acc_valid_o,
    output idn_pkg::idn_slot_t                                     acc_slot_o,
    output idn_pkg::idn_tag_t                                      acc_tag_o
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_codec_disp: illegal configuration");
  end

  import idn_pkg::*;

  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned NL = CFG.NUM_LANES;
  localparam int unsigned NR = NCH + 1;  // requesters: decode ports, then the encode port
  localparam int unsigned ENC = NCH;
  localparam int unsigned NR_W = $clog2(NR);
  localparam int unsigned NCH_W = (NCH > 1) ? $clog2(NCH) : 1;
  localparam int unsigned SI_W = $clog2(CFG.BUF_SECTORS);  // slot index into the slot state
  // Jobs given to a lane and not returned: the queued ones, one past the queue whose
  // syndromes are not captured yet, one result waiting.
  localparam int unsigned OUT_MAX = idn_codec_pkg::IDN_LANE_JQ + 2;
  localparam int unsigned OUT_W = $clog2(OUT_MAX + 1);
  localparam int unsigned SC_D = 2;

  // ---------------------------------------------------------------------------------------
  // Lane choice
  // ---------------------------------------------------------------------------------------
  logic [NL-1:0][OUT_W-1:0] out_q;
  logic [NL-1:0]            lane_free;
  logic [NL-1:0]            lane_idle;
  logic [NL-1:0]            lane_ahead;
  logic [NL-1:0]            lane_deep;
  logic [NL-1:0]            lane_pick;
  logic                     lane_avail;

  function automatic logic [NL-1:0] lowest_one(logic [NL-1:0] v);
    return v & (~v + NL'(1));
  endfunction

  // Preference, lowest lane within a class: a lane with no job and no result outstanding,
  // then any lane with an empty stream (a result still waiting for the solvers), then a
  // lane whose read side still walks its only job (the new job's words are read before
  // that job's last units, so it follows without a gap), then a lane with a job queued
  // behind the one in use (a whole sector of units ahead of the new job), then any lane
  // with room: one at the end of its only job, where the read latency can leave a gap.
  for (genvar l = 0; l < NL; l++) begin : g_idle
    assign lane_free[l]  = lane_job_ready_i[l] && lane_idle_i[l] && (out_q[l] == '0);
    assign lane_idle[l]  = lane_job_ready_i[l] && lane_idle_i[l];
    assign lane_ahead[l] = lane_job_ready_i[l] && lane_ahead_i[l];
    assign lane_deep[l]  = lane_job_ready_i[l] && lane_deep_i[l];
  end

  always_comb begin
    if (lane_free != '0) begin
      lane_pick = lowest_one(lane_free);
    end else if (lane_idle != '0) begin
      lane_pick = lowest_one(lane_idle);
    end else if (lane_ahead != '0) begin
      lane_pick = lowest_one(lane_ahead);
    end else if (lane_deep != '0) begin
      lane_pick = lowest_one(lane_deep);
    end else begin
      lane_pick = lowest_one(lane_job_ready_i);
    end
  end
  assign lane_avail = (lane_job_ready_i != '0);

  // ---------------------------------------------------------------------------------------
  // Requests and arbitration
  // ---------------------------------------------------------------------------------------
  logic         [  NR-1:0] req;
  logic         [  NR-1:0] gnt;
  logic         [NR_W-1:0] gnt_idx;
  logic         [ NCH-1:0] shortcut;
  logic                    sc_in_ready;
  logic                    take;
  logic                    take_enc;
  logic                    take_sc;
  logic                    take_lane;
  idn_dec_job_t            dec_sel;

  logic                    run_q;  // out of reset: no job is accepted while the reset is applied

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  for (genvar c = 0; c < NCH; c++) begin : g_req
    assign shortcut[c] = dec_job_i[c].raw || dec_job_i[c].drop ||
                         (dec_job_i[c].zero_cnt <= erased_thresh_i);
    assign req[c] = run_q && dec_job_valid_i[c] && !busy_i[dec_job_i[c].slot[SI_W-1:0]] &&
                    (shortcut[c] ? sc_in_ready : lane_avail);
  end
  assign req[ENC] = run_q && enc_job_valid_i && !busy_i[enc_job_i.slot[SI_W-1:0]] && lane_avail;

  idn_rr_arb #(
      .N(NR)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (take),
      .lock_i   (1'b0)
  );

  assign take            = (gnt != '0);
  assign take_enc        = take && (gnt_idx == NR_W'(ENC));
  assign dec_sel         = dec_job_i[NCH_W'(gnt_idx)];
  assign take_sc         = take && !take_enc && shortcut[NCH_W'(gnt_idx)];
  assign take_lane       = take && !take_sc;
  assign dec_job_ready_o = gnt[NCH-1:0];
  assign enc_job_ready_o = gnt[ENC];

  // ---------------------------------------------------------------------------------------
  // Lane job and shortcut result
  // ---------------------------------------------------------------------------------------
  idn_sec_res_t                      sc_res;
  logic         [$clog2(SC_D+1)-1:0] sc_cnt;

  always_comb begin
    lane_job_o      = '0;
    lane_job_o.enc  = take_enc;
    lane_job_o.dec  = take_enc ? '0 : dec_sel;
    lane_job_o.encj = take_enc ? enc_job_i : '0;
  end
  assign lane_job_valid_o = take_lane ? lane_pick : '0;

  always_comb begin
    sc_res       = '0;
    sc_res.slot  = dec_sel.slot;
    sc_res.tag   = dec_sel.tag;
    sc_res.sect  = dec_sel.sect;
    sc_res.res   = dec_sel.drop ? IDN_SR_DROPPED : (dec_sel.raw ? IDN_SR_CLEAN : IDN_SR_ERASED);
    sc_res.cbits = '0;
  end

  idn_fifo #(
      .T    (idn_sec_res_t),
      .DEPTH(SC_D)
  ) u_sc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_sc),
      .in_ready_o (sc_in_ready),
      .in_data_i  (sc_res),
      .out_valid_o(sc_valid_o),
      .out_ready_i(sc_ready_i),
      .out_data_o (sc_res_o),
      .count_o    (sc_cnt)
  );

  assign acc_valid_o = take;
  assign acc_slot_o  = take_enc ? enc_job_i.slot : dec_sel.slot;
  assign acc_tag_o   = take_enc ? enc_job_i.tag : dec_sel.tag;

  // ---------------------------------------------------------------------------------------
  // Jobs outstanding per lane
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NL; l++) begin
        if (lane_job_valid_o[l] && !lane_ret_i[l]) begin
          out_q[l] <= out_q[l] + 1'b1;
        end else if (!lane_job_valid_o[l] && lane_ret_i[l]) begin
          out_q[l] <= out_q[l] - 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  a_lane_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_job_valid_o));
  // No job waits behind a lane's stream while another lane's stream is empty
  a_lane_idle_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_lane && (lane_idle != '0) |-> (lane_job_valid_o & lane_idle) != '0);
  // A job goes to a lane at the end of its only job only when no lane with room can take
  // it without a gap
  a_lane_gapless_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_lane && ((lane_idle | lane_ahead | lane_deep) != '0) |->
      (lane_job_valid_o & (lane_idle | lane_ahead | lane_deep)) != '0);
  // A lane takes every job given to it
  a_lane_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lane_job_valid_o & ~lane_job_ready_i) == '0);
  a_sc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_sc |-> sc_in_ready);
  a_sc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sc_cnt) <= SC_D);
  a_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> 32'(acc_slot_o) < CFG.BUF_SECTORS);
  a_sc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_valid_o && !sc_ready_i |=> sc_valid_o && $stable(
      sc_res_o
  ));
  for (genvar l = 0; l < NL; l++) begin : g_out_sva
    a_out_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[l] <= OUT_W'(OUT_MAX));
    a_out_ret :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_ret_i[l] |-> (out_q[l] != '0) || lane_job_valid_o[l]);
  end
`endif

endmodule
