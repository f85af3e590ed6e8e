// idn_lane_enc: encode side of one codec lane: message stream and parity hand-off.
// Function: the E1 stage takes the data units of an encode job, then inserts the eight
//   metadata bytes (address tag and CRC-32 of data and tag, the CRC from meta_crc_i) as
//   whole units; the message funnel feeds u(x) x^D behind P-D leading zero bits (degree
//   deficit D) into the section cascade; when the last message token has passed the
//   t-selected section, the parity wave is launched there (par_units blocks) and the spare
//   writer idn_lane_wr assembles and writes the spare words, then enc_done.
// Latency: data unit to the message block register 2 cycles; last message block to the
//   first spare word about t + t/2 + 8 cycles.
// Handshakes: units valid/ready (enc_take_i when data_ready_o; no unit while meta_due_o);
//   the message stream to the cascade has no back-pressure; buffer write and enc_done
//   valid/ready through idn_lane_wr. The first message block of a sector waits for
//   first_ok_i (the decode side empty); the last waits for the previous parity wave.
module idn_lane_enc #(
    parameter  idn_pkg::idn_cfg_t CFG       = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               buf_req_t = logic,
    localparam int unsigned       P         = CFG.LANE_W,
    localparam int unsigned       NSEC      = CFG.T_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    // Data units of the encode job at the unit stage
    input logic enc_take_i,
    input idn_pkg::idn_enc_job_t enc_job_i,
    input logic [P-1:0] unit_i,
    input logic unit_first_i,
    input logic unit_last_i,
    output logic data_ready_o,  // the E1 stage takes a data unit
    output logic meta_due_o,  // metadata units pending: no unit taken
    // CRC-32 of the sector's data and tag (the lane's CRC register, final step)
    output idn_pkg::idn_atag_t atag_o,
    input logic [31:0] meta_crc_i,
    // Mode change and activity
    input logic first_ok_i,  // a first message block may enter
    output logic active_o,  // encode work ahead of or in the cascade
    // Message stream to the section cascade
    output logic msg_valid_o,
    output logic msg_first_o,
    output logic msg_last_o,
    output logic [P-1:0] msg_blk_o,
    input logic tok_busy_i,
    input logic [NSEC-1:0] tok_last_i,
    // Parity wave
    output logic fir_go_o,
    output logic [NSEC-1:0] fir_tsel_o,
    input logic par_valid_i,
    input logic [P-1:0] par_blk_i,
    // Spare words to the buffer port
    output logic wr_valid_o,
    input logic wr_ready_i,
    output buf_req_t wr_req_o,
    output logic wr_last_o,
    input logic wr_done_i,
    // Encode result
    output idn_pkg::idn_enc_done_t enc_done_o,
    output logic enc_done_valid_o,
    input logic enc_done_ready_i
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_lane_enc: illegal configuration");
  end
  if (!idn_lane_tab_pkg::lt_has_table(CFG)) begin : g_check_tab
    $fatal(1, "idn_lane_enc: no generated table for this field, lane width and T_MAX");
  end

  import idn_lane_tab_pkg::*;

  localparam int unsigned BB = P / 8;
  localparam int unsigned MU = 8 / BB;  // metadata units (tag and CRC)
  localparam int unsigned MU_W = (MU > 1) ? $clog2(MU) : 1;
  localparam lt_geom_tab_t GEOM = lt_geom(CFG);

  if ((MU * BB != 8) || (MU < 1)) begin : g_check_mu
    $fatal(1, "idn_lane_enc: the metadata must fill whole units");
  end

  typedef struct packed {
    idn_pkg::idn_enc_job_t job;
    logic [63:0]           meta;  // area bytes S .. S+7: tag and CRC, little-endian
  } enc_ctx_t;

  // ---------------------------------------------------------------------------------------
  // E1 stage: data units, then metadata units
  // ---------------------------------------------------------------------------------------
  idn_pkg::idn_enc_job_t            e1_job_q;
  logic                             e1_v_q;
  logic                             e1_first_q;
  logic                             e1_last_q;
  logic                  [   P-1:0] e1_blk_q;
  logic                  [MU_W-1:0] meta_cnt_q;
  logic                             meta_due_q;
  logic                             e1_free;
  logic                             e1_take;
  logic                             meta_load;
  logic                  [    63:0] meta_word;
  logic                  [   P-1:0] meta_unit;
  logic                  [    63:0] meta_shift;
  enc_ctx_t                         iir_ctx_q;
  logic                             iir_v_q;
  logic                  [NSEC-1:0] iir_tsel_q;

  assign atag_o     = e1_job_q.atag;
  assign meta_word  = {meta_crc_i, e1_job_q.atag};
  assign meta_shift = meta_word >> (P * meta_cnt_q);
  always_comb begin
    for (int q = 0; q < BB; q++) begin
      meta_unit[P-1-8*q-:8] = meta_shift[8*q+:8];
    end
  end

  // The first metadata unit hands the sector to the parity side (one sector at a time).
  assign e1_free      = !e1_v_q || e1_take;
  assign data_ready_o = e1_free;
  assign meta_due_o   = meta_due_q;
  assign meta_load    = meta_due_q && e1_free && ((meta_cnt_q != '0) || !iir_v_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_v_q     <= 1'b0;
      meta_due_q <= 1'b0;
      meta_cnt_q <= '0;
    end else begin
      if (e1_free) e1_v_q <= enc_take_i || meta_load;
      if (enc_take_i && unit_last_i) begin
        meta_due_q <= 1'b1;
      end else if (meta_load && (meta_cnt_q == MU_W'(MU - 1))) begin
        meta_due_q <= 1'b0;
      end
      if (meta_load) begin
        meta_cnt_q <= (meta_cnt_q == MU_W'(MU - 1)) ? '0 : meta_cnt_q + MU_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enc_take_i && unit_first_i) begin
      e1_job_q <= enc_job_i;
    end
    if (enc_take_i) begin
      e1_blk_q   <= unit_i;
      e1_first_q <= unit_first_i;
      e1_last_q  <= 1'b0;
    end else if (meta_load) begin
      e1_blk_q   <= meta_unit;
      e1_first_q <= 1'b0;
      e1_last_q  <= (meta_cnt_q == MU_W'(MU - 1));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Message funnel: with a degree deficit D the message is u(x) x^D, fed behind P-D
  // leading zero bits so that the parity phase starts on a block boundary.
  // ---------------------------------------------------------------------------------------
  logic         m_v_q;
  logic         m_first_q;
  logic         m_last_q;
  logic [P-1:0] m_blk_q;
  logic [P-1:0] m_prev_q;
  logic [  6:0] m_sh_q;
  logic         m_flush_en_q;
  logic         m_flush_q;
  logic         m_free;
  logic         m_go;
  logic         m_load;
  logic         m_flush_load;
  logic [  6:0] m_sh;
  logic         m_flush_en;
  logic [P-1:0] m_prev;
  logic [P-1:0] m_funnel;
  logic         par_busy;
  logic         wr_busy;

  assign m_sh = e1_first_q ? GEOM[e1_job_q.t].enc_sh : m_sh_q;
  assign m_flush_en = e1_first_q ? GEOM[e1_job_q.t].enc_flush : m_flush_en_q;
  assign m_prev = e1_first_q ? '0 : m_prev_q;
  assign m_funnel   = m_flush_q ? P'({m_prev_q, {P{1'b0}}} >> m_sh_q) :
                                  P'({m_prev, e1_blk_q} >> m_sh);

  // The first message block waits for the decode path to be empty and the syndromes
  // captured; the last waits for the previous parity wave to be over (FIR state reload).
  assign m_go = m_v_q && (!m_first_q || first_ok_i) && (!m_last_q || !par_busy);
  assign m_free = !m_v_q || m_go;
  assign m_flush_load = m_free && m_flush_q;
  assign e1_take = m_free && e1_v_q && !m_flush_q;
  assign m_load = e1_take || m_flush_load;
  assign active_o = e1_v_q || m_v_q || tok_busy_i || meta_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_v_q     <= 1'b0;
      m_flush_q <= 1'b0;
    end else begin
      if (m_free) m_v_q <= m_load;
      if (e1_take && e1_last_q && m_flush_en) begin
        m_flush_q <= 1'b1;
      end else if (m_flush_load) begin
        m_flush_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_load) begin
      m_blk_q   <= m_funnel;
      m_first_q <= e1_take && e1_first_q;
      m_last_q  <= m_flush_load || (e1_last_q && !m_flush_en);
    end
    if (e1_take) begin
      m_prev_q     <= e1_blk_q;
      m_sh_q       <= m_sh;
      m_flush_en_q <= m_flush_en;
    end
  end

  assign msg_valid_o = m_go;
  assign msg_first_o = m_first_q;
  assign msg_last_o  = m_last_q;
  assign msg_blk_o   = m_blk_q;

  // ---------------------------------------------------------------------------------------
  // Parity side: hand-off, launch at the t-selected section, writer
  // ---------------------------------------------------------------------------------------
  logic                              launch_pend_q;
  logic                              launch;
  logic                   [     6:0] go_cnt_q;
  logic                   [NSEC-1:0] fir_tsel_q;
  logic                              fir_go;
  idn_pkg::idn_enc_done_t            iir_done;
  logic                   [     6:0] par_sh;
  logic                   [     6:0] par_units;

  assign iir_done.slot = iir_ctx_q.job.slot;
  assign iir_done.tag  = iir_ctx_q.job.tag;
  assign iir_done.sect = iir_ctx_q.job.sect;
  assign par_sh        = GEOM[iir_ctx_q.job.t].par_sh;
  assign par_units     = GEOM[iir_ctx_q.job.t].par_units;
  // Launch one cycle after the last message block has loaded the top section's FIR state.
  assign launch        = launch_pend_q && !wr_busy;
  assign fir_go        = (go_cnt_q != '0);
  assign fir_go_o      = fir_go;
  assign fir_tsel_o    = fir_tsel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iir_v_q       <= 1'b0;
      launch_pend_q <= 1'b0;
      go_cnt_q      <= '0;
      iir_tsel_q    <= '0;
      fir_tsel_q    <= '0;
    end else begin
      if (meta_load && (meta_cnt_q == '0)) begin
        iir_tsel_q <= NSEC'(1) << (e1_job_q.t - idn_pkg::idn_t_t'(1));
      end
      if (launch) begin
        fir_tsel_q <= iir_tsel_q;
      end
      if (meta_load && (meta_cnt_q == '0)) begin
        iir_v_q <= 1'b1;
      end else if (launch) begin
        iir_v_q <= 1'b0;
      end
      if (|(tok_last_i & iir_tsel_q) && iir_v_q) begin
        launch_pend_q <= 1'b1;
      end else if (launch) begin
        launch_pend_q <= 1'b0;
      end
      if (launch) begin
        go_cnt_q <= par_units;
      end else if (fir_go) begin
        go_cnt_q <= go_cnt_q - 7'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_load && (meta_cnt_q == '0)) begin
      iir_ctx_q.job  <= e1_job_q;
      iir_ctx_q.meta <= meta_word;
    end
  end

  idn_lane_wr #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (launch),
      .done_i          (iir_done),
      .meta_i          (iir_ctx_q.meta),
      .par_sh_i        (par_sh),
      .par_units_i     (par_units),
      .busy_o          (wr_busy),
      .par_busy_o      (par_busy),
      .par_valid_i     (par_valid_i),
      .par_blk_i       (par_blk_i),
      .wr_valid_o      (wr_valid_o),
      .wr_ready_i      (wr_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_last_o       (wr_last_o),
      .wr_done_i       (wr_done_i),
      .enc_done_o      (enc_done_o),
      .enc_done_valid_o(enc_done_valid_o),
      .enc_done_ready_i(enc_done_ready_i)
  );

`ifndef SYNTHESIS
  // The lane offers no unit while the metadata units are inserted.
  a_no_unit_meta :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_take_i |-> !meta_due_q);
  // A data unit is taken only when the E1 stage has room.
  a_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_take_i |-> e1_free);
  // The t-select of a sector is one-hot.
  a_tsel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iir_v_q |-> $onehot(iir_tsel_q));
  // The parity wave starts only after the previous sector's words are all out.
  a_launch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch |-> !par_busy && !fir_go);
`endif

endmodule
