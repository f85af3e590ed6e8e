// idn_phy: PHY adapter of one channel.
// Function: registers the sequencer's bus cycle onto the NAND PHY interface (per-die CE#,
//   CLE, ALE, WE and RE beat enables, DQ, DQ/DQS output enables) and drives the DQS
//   capture gate from the first data-out request until every requested byte has returned;
//   registers the returned bytes; synchronizes R/B# (two flops); holds the receive path
//   (request tags, credited receive FIFO, zero count, descrambler, word packing, decode
//   jobs) and the transmit path (buffer reads, unpacking, scrambler, transmit FIFO); owns
//   the channel's buffer client port (receive-path writes first, then transmit reads) and
//   the DQ-busy level (a cycle with any command, address or data beat on the bus).
// Latency: bus cycle to PHY pins 1 cycle; PHY return to the receive FIFO 2 cycles.
// Handshakes: buffer port valid/ready with a registered request (held until ready); read
//   responses at a fixed latency; receive descriptors valid/ready (a drop descriptor, whose
//   sector the sequencer discarded, goes to its own queue); see idn_phy_rx and idn_phy_tx
//   for the queues.
module idn_phy #(
    parameter  idn_pkg::idn_cfg_t CFG       = idn_pkg::IDN_CFG_DATACENTER,
    parameter  int unsigned       CH        = 0,
    parameter  int unsigned       RX_DEPTH  = 16,
    parameter  type               buf_req_t = logic,
    parameter  type               buf_rsp_t = logic,
    parameter  type               phy_req_t = logic,
    parameter  type               phy_rsp_t = logic,
    localparam int unsigned       B         = CFG.PHY_BEATS,
    localparam int unsigned       D         = CFG.DIES_PER_CH
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // Bus cycle from the sequencer
    input  logic                                                       bus_ce_en_i,
    input  logic                        [idn_pkg::IDN_LDIE_W-1:0]      bus_ce_die_i,
    input  logic                                                       bus_cle_i,
    input  logic                                                       bus_ale_i,
    input  logic                        [                  B-1:0]      bus_we_i,
    input  logic                        [                  B-1:0]      bus_re_i,
    input  logic                        [                  B-1:0][7:0] bus_dq_i,
    input  logic                                                       bus_dqs_oe_i,
    input  logic                                                       bus_rx_seq_i,
    input  logic                                                       bus_rx_first_i,
    input  logic                                                       bus_rx_last_i,
    // Receive side towards the sequencer
    output logic                                                       rxs_valid_o,
    output logic                        [                  B-1:0][7:0] rxs_dq_o,
    output logic                                                       rx_credit_o,
    output logic                                                       rx_busy_o,
    input  logic                                                       cut_i,
    input  idn_chan_pkg::idn_chan_rxd_t                                rxd_i,
    input  logic                                                       rxd_valid_i,
    output logic                                                       rxd_ready_o,
    // Transmit side from the sequencer
    input  idn_chan_pkg::idn_chan_txd_t                                txd_i,
    input  logic                                                       txd_valid_i,
    output logic                                                       txd_ready_o,
    output logic                                                       txq_valid_o,
    input  logic                                                       txq_ready_i,
    output logic                        [                  B-1:0][7:0] txq_dq_o,
    output logic                        [                  B-1:0]      txq_be_o,
    output logic                                                       txq_last_o,
    output logic                                                       txq_jump_o,
    output idn_chan_pkg::idn_chan_col_t                                txq_col_o,
    // Program slot read whole (pulse): its data has left the buffer
    output logic                                                       txr_valid_o,
    output idn_pkg::idn_slot_t                                         txr_slot_o,
    // Synchronized R/B# (1: ready)
    output logic                        [                  D-1:0]      rb_o,
    // NAND PHY interface
    output phy_req_t                                                   phy_req_o,
    input  phy_rsp_t                                                   phy_rsp_i,
    // Buffer client port
    output buf_req_t                                                   buf_req_o,
    output logic                                                       buf_req_valid_o,
    input  logic                                                       buf_req_ready_i,
    input  buf_rsp_t                                                   buf_rsp_i,
    input  logic                                                       buf_rsp_valid_i,
    // Decode jobs
    output idn_pkg::idn_dec_job_t                                      dec_job_o,
    output logic                                                       dec_job_valid_o,
    input  logic                                                       dec_job_ready_i,
    // Abort by tag and operation start (abort list)
    input  logic                                                       abort_valid_i,
    input  idn_pkg::idn_tag_t                                          abort_tag_i,
    input  logic                                                       op_new_valid_i,
    input  idn_pkg::idn_tag_t           [                    1:0]      op_new_tag_i,
    // DQ bus busy this cycle
    output logic                                                       dq_busy_o
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  typedef logic [CFG.AXI_DW-1:0] word_t;

  // Receive-path buffer word with the decode job of the sector on its last word.
  typedef struct packed {
    word_t                  data;
    idn_slot_t              slot;
    logic [IDN_BWORD_W-1:0] word;
    logic                   job_v;
    idn_dec_job_t           job;
  } wrd_t;

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_phy: illegal configuration");
  end
  if ($bits(phy_req_t) != D + 3 + 2 * B + 8 * B + 1 + 1) begin : g_check_phy_req
    $fatal(1, "idn_phy: phy_req_t does not match the configuration");
  end
  if (RX_DEPTH < IDN_PHY_LAT_MAX + 4) begin : g_check_rx_depth
    $fatal(1, "idn_phy: RX_DEPTH must cover the PHY latency");
  end

  // ---------------------------------------------------------------------------------------
  // PHY output register and DQS gate
  // ---------------------------------------------------------------------------------------
  logic              rx_outstanding;
  logic              re_any;
  logic [D-1:0]      ce_n_q;
  logic              cle_q;
  logic              ale_q;
  logic [B-1:0]      we_q;
  logic [B-1:0]      re_q;
  logic              dq_oe_q;
  logic              dqs_oe_q;
  logic [B-1:0][7:0] dq_q;

  assign re_any = |bus_re_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_n_q    <= '1;
      cle_q     <= 1'b0;
      ale_q     <= 1'b0;
      we_q      <= '0;
      re_q      <= '0;
      dq_oe_q   <= 1'b0;
      dqs_oe_q  <= 1'b0;
      dq_busy_o <= 1'b0;
    end else begin
      for (int unsigned d = 0; d < D; d++) begin
        ce_n_q[d] <= !(bus_ce_en_i && (bus_ce_die_i == IDN_LDIE_W'(d)));
      end
      cle_q     <= bus_cle_i;
      ale_q     <= bus_ale_i;
      we_q      <= bus_we_i;
      re_q      <= bus_re_i;
      dq_oe_q   <= |bus_we_i;
      dqs_oe_q  <= bus_dqs_oe_i;
      dq_busy_o <= (|bus_we_i) || re_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|bus_we_i) begin
      dq_q <= bus_dq_i;
    end
  end

  // The gate opens with the first request on the pins and closes after the last return.
  always_comb begin
    phy_req_o          = '0;
    phy_req_o.ce_n     = ce_n_q;
    phy_req_o.cle      = cle_q;
    phy_req_o.ale      = ale_q;
    phy_req_o.we       = we_q;
    phy_req_o.re       = re_q;
    phy_req_o.dq_oe    = dq_oe_q;
    phy_req_o.dqs_oe   = dqs_oe_q;
    phy_req_o.dqs_gate = rx_outstanding;
    phy_req_o.dq       = dq_q;
  end

  // ---------------------------------------------------------------------------------------
  // PHY input register and R/B# synchronizer
  // ---------------------------------------------------------------------------------------
  logic [B-1:0]      ret_valid_q;
  logic [B-1:0][7:0] ret_dq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
    end else begin
      ret_valid_q <= phy_rsp_i.dq_valid & {B{rx_outstanding}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (|phy_rsp_i.dq_valid) begin
      ret_dq_q <= phy_rsp_i.dq;
    end
  end

  idn_sync #(
      .WIDTH      (D),
      .STAGES     (2),
      .RESET_VALUE({D{1'b1}})
  ) u_rb_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (phy_rsp_i.rb_n),
      .q_o   (rb_o)
  );

  // ---------------------------------------------------------------------------------------
  // Receive and transmit paths
  // ---------------------------------------------------------------------------------------
  wrd_t                           wrd;
  logic                           wrd_valid;
  logic                           wrd_ready;
  logic                           job_push;
  logic                           dec_room;
  logic                           rd_valid;
  idn_slot_t                      rd_slot;
  logic         [IDN_BWORD_W-1:0] rd_word;
  logic                           rd_grant;
  logic                           req_valid_q;
  logic                           req_job_v_q;
  idn_dec_job_t                   req_job_q;
  logic                           load;
  logic                           take_wr;

  // Receive descriptors wait here from the sector's first data-out cycle until its first
  // bytes reach the receive stage: at most two sectors are in between.
  localparam int unsigned RXD_DEPTH = 4;

  idn_chan_rxd_t                           rxq;
  logic                                    rxq_valid;
  logic                                    rxq_ready;
  logic          [$clog2(RXD_DEPTH+1)-1:0] rxq_cnt;

  // Drop descriptors (sectors discarded after a cut) never wait behind or in front of the
  // descriptors of sectors whose data comes: their own queue, taken by the receive path
  // when it has no word of its own. The ready seen by the sequencer is that of the queue
  // the descriptor goes to (the drop flag does not depend on ready).
  localparam int unsigned DRQ_DEPTH = 2;

  idn_chan_rxd_t                           drq;
  logic                                    drq_valid;
  logic                                    drq_ready;
  logic                                    drq_in_ready;
  logic                                    rxq_in_ready;
  logic          [$clog2(DRQ_DEPTH+1)-1:0] drq_cnt;

  assign rxd_ready_o = rxd_i.drop ? drq_in_ready : rxq_in_ready;

  idn_fifo #(
      .T    (idn_chan_rxd_t),
      .DEPTH(DRQ_DEPTH)
  ) u_drq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rxd_valid_i && rxd_i.drop),
      .in_ready_o (drq_in_ready),
      .in_data_i  (rxd_i),
      .out_valid_o(drq_valid),
      .out_ready_i(drq_ready),
      .out_data_o (drq),
      .count_o    (drq_cnt)
  );

  idn_fifo #(
      .T    (idn_chan_rxd_t),
      .DEPTH(RXD_DEPTH)
  ) u_rxd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rxd_valid_i && !rxd_i.drop),
      .in_ready_o (rxq_in_ready),
      .in_data_i  (rxd_i),
      .out_valid_o(rxq_valid),
      .out_ready_i(rxq_ready),
      .out_data_o (rxq),
      .count_o    (rxq_cnt)
  );

  idn_phy_rx #(
      .CFG     (CFG),
      .CH      (CH),
      .RX_DEPTH(RX_DEPTH),
      .wrd_t   (wrd_t)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (re_any),
      .req_seq_i      (bus_rx_seq_i),
      .req_first_i    (bus_rx_first_i),
      .req_last_i     (bus_rx_last_i),
      .ret_valid_i    (ret_valid_q),
      .ret_dq_i       (ret_dq_q),
      .outstanding_o  (rx_outstanding),
      .rxs_valid_o    (rxs_valid_o),
      .rxs_dq_o       (rxs_dq_o),
      .credit_o       (rx_credit_o),
      .cut_i          (cut_i),
      .busy_o         (rx_busy_o),
      .rxd_i          (rxq),
      .rxd_valid_i    (rxq_valid),
      .rxd_ready_o    (rxq_ready),
      .drop_i         (drq),
      .drop_valid_i   (drq_valid),
      .drop_ready_o   (drq_ready),
      .wrd_o          (wrd),
      .wrd_valid_o    (wrd_valid),
      .wrd_ready_i    (wrd_ready),
      .job_push_i     (job_push),
      .job_pend_i     (req_job_v_q),
      .job_i          (req_job_q),
      .dec_job_o      (dec_job_o),
      .dec_job_valid_o(dec_job_valid_o),
      .dec_job_ready_i(dec_job_ready_i),
      .dec_room_o     (dec_room),
      .abort_valid_i  (abort_valid_i),
      .abort_tag_i    (abort_tag_i),
      .op_new_valid_i (op_new_valid_i),
      .op_new_tag_i   (op_new_tag_i)
  );

  idn_phy_tx #(
      .CFG   (CFG),
      .word_t(word_t)
  ) u_tx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .txd_i      (txd_i),
      .txd_valid_i(txd_valid_i),
      .txd_ready_o(txd_ready_o),
      .rd_valid_o (rd_valid),
      .rd_slot_o  (rd_slot),
      .rd_word_o  (rd_word),
      .rd_grant_i (rd_grant),
      .rsp_valid_i(buf_rsp_valid_i),
      .rsp_data_i (word_t'(buf_rsp_i.rdata)),
      .txq_valid_o(txq_valid_o),
      .txq_ready_i(txq_ready_i),
      .txq_dq_o   (txq_dq_o),
      .txq_be_o   (txq_be_o),
      .txq_last_o (txq_last_o),
      .txq_jump_o (txq_jump_o),
      .txq_col_o  (txq_col_o),
      .txr_valid_o(txr_valid_o),
      .txr_slot_o (txr_slot_o)
  );

  // ---------------------------------------------------------------------------------------
  // Buffer port: one registered request, loaded when empty or being accepted. Receive
  // writes go first (they hold receive credits); a word carrying a decode job is loaded
  // only while the decode job queue has a free entry beyond the one the job word in the
  // request holds (dec_room), and the job is queued when the buffer accepts the word (the
  // codeword has then landed). So a job word loaded in the cycle the request's own job word
  // is accepted waits for an entry of its own.
  // ---------------------------------------------------------------------------------------

  assign load      = !req_valid_q || buf_req_ready_i;
  assign take_wr   = wrd_valid && (!wrd.job_v || dec_room);
  assign wrd_ready = load && take_wr;
  assign rd_grant  = load && !take_wr && rd_valid;
  assign job_push  = req_valid_q && buf_req_ready_i && req_job_v_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_job_v_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= take_wr || rd_valid;
      req_job_v_q <= take_wr && wrd.job_v;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wrd_ready) begin
      buf_req_o.we    <= 1'b1;
      buf_req_o.slot  <= wrd.slot;
      buf_req_o.word  <= wrd.word;
      buf_req_o.wdata <= wrd.data;
      req_job_q       <= wrd.job;
    end else if (rd_grant) begin
      buf_req_o.we    <= 1'b0;
      buf_req_o.slot  <= rd_slot;
      buf_req_o.word  <= rd_word;
      buf_req_o.wdata <= '0;
    end
  end

  assign buf_req_valid_o = req_valid_q;

`ifndef SYNTHESIS
  a_buf_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_req_valid_o && !buf_req_ready_i |=> buf_req_valid_o && $stable(
      buf_req_o
  ));
  // The bus never carries write and read strobes, or command and address, together.
  a_we_re_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((|phy_req_o.we) && (|phy_req_o.re)));
  a_cle_ale_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(phy_req_o.cle && phy_req_o.ale));
  a_ce_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(~phy_req_o.ce_n));
  // Returned bytes are only accepted inside the gate.
  a_ret_in_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|phy_rsp_i.dq_valid) |-> phy_req_o.dqs_gate);
`endif

endmodule
