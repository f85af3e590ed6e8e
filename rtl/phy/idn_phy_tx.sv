// idn_phy_tx: transmit path of the PHY adapter (buffer towards die data input).
// Function: for each program sector descriptor, reads the sector area's words from its
//   slot (fill positions read nothing and send FFh), unpacks each word into groups of
//   BEATS bytes (the area's last group carries the remaining bytes only), scrambles them
//   (LFSR loaded with the sector seed at the area start) and queues them in the transmit
//   FIFO that the sequencer drains with data-in cycles. The first group of an area that
//   follows a hole carries the change write column flag and the area's column. Reports
//   each slot whose last word has returned from the buffer (its data has left the buffer).
// Latency: descriptor to first FIFO entry: one buffer read latency plus 2 cycles; slot
//   read report in the cycle the area's last word returns.
// Handshakes: descriptors valid/ready; buffer reads are issued only with room in the word
//   staging FIFO for their response (fixed-latency responses, no back-pressure); the
//   transmit FIFO is valid/ready towards the sequencer; slot read reports are pulses.
module idn_phy_tx #(
    parameter  idn_pkg::idn_cfg_t CFG    = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               word_t = logic,
    localparam int unsigned       B      = CFG.PHY_BEATS
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    // Program sector descriptors from the sequencer
    input  idn_chan_pkg::idn_chan_txd_t                                 txd_i,
    input  logic                                                        txd_valid_i,
    output logic                                                        txd_ready_o,
    // Buffer reads (granted by the PHY adapter's buffer port) and their responses
    output logic                                                        rd_valid_o,
    output idn_pkg::idn_slot_t                                          rd_slot_o,
    output logic                        [idn_pkg::IDN_BWORD_W-1:0]      rd_word_o,
    input  logic                                                        rd_grant_i,
    input  logic                                                        rsp_valid_i,
    input  word_t                                                       rsp_data_i,
    // Transmit FIFO towards the sequencer's data-in cycles
    output logic                                                        txq_valid_o,
    input  logic                                                        txq_ready_i,
    output logic                        [                   B-1:0][7:0] txq_dq_o,
    output logic                        [                   B-1:0]      txq_be_o,
    output logic                                                        txq_last_o,
    output logic                                                        txq_jump_o,
    output idn_chan_pkg::idn_chan_col_t                                 txq_col_o,
    // Slot whose area has been read whole (pulse, in descriptor order)
    output logic                                                        txr_valid_o,
    output idn_pkg::idn_slot_t                                          txr_slot_o
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned WB = CFG.AXI_DW / 8;
  localparam int unsigned WB_LOG = $clog2(WB);
  localparam int unsigned GPW = WB / B;
  localparam int unsigned GRP_W = (GPW > 1) ? $clog2(GPW) : 1;
  // Word staging depth: enough reads in flight for the PHY rate at a few cycles of buffer
  // latency (one word lasts GPW cycles on the bus).
  localparam int unsigned STG_DEPTH = (GPW >= 8) ? 2 : 4;
  localparam int unsigned STG_CW = $clog2(STG_DEPTH + 1);
  localparam int unsigned TXD_DEPTH = 4;
  localparam int unsigned TXQ_DEPTH = 8;
  localparam logic [CH_AREA_W-1:0] BEATS_A = CH_AREA_W'(B);

  // ---------------------------------------------------------------------------------------
  // Descriptor queue and read issue
  // ---------------------------------------------------------------------------------------
  idn_chan_txd_t                           hd;
  logic                                    hd_valid;
  logic                                    hd_pop;
  logic          [$clog2(TXD_DEPTH+1)-1:0] hd_cnt;
  logic                                    ud_push;
  logic                                    ud_in_ready;
  idn_chan_txd_t                           ud;
  logic                                    ud_valid;
  logic                                    ud_pop;
  logic          [                    1:0] ud_cnt;
  logic                                    iss_pushed_q;
  logic          [        IDN_BWORD_W-1:0] wcnt_q;
  logic          [        IDN_BWORD_W-1:0] nwords;
  logic          [             STG_CW-1:0] outst_q;
  logic          [             STG_CW-1:0] stg_cnt;
  logic                                    room;
  logic                                    last_word;

  idn_fifo #(
      .T    (idn_chan_txd_t),
      .DEPTH(TXD_DEPTH)
  ) u_txd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (txd_valid_i),
      .in_ready_o (txd_ready_o),
      .in_data_i  (txd_i),
      .out_valid_o(hd_valid),
      .out_ready_i(hd_pop),
      .out_data_o (hd),
      .count_o    (hd_cnt)
  );

  // Words of the area: ceil(nbytes / WB), WB a power of two.
  assign nwords = IDN_BWORD_W'((hd.nbytes + CH_AREA_W'(WB - 1)) >> WB_LOG);
  assign room = ({1'b0, outst_q} + {1'b0, stg_cnt}) < (STG_CW + 1)'(STG_DEPTH);
  assign last_word = (wcnt_q + IDN_BWORD_W'(1)) == nwords;

  assign rd_valid_o = hd_valid && !hd.fill && room && (iss_pushed_q || ud_in_ready);
  assign rd_slot_o = hd.slot;
  assign rd_word_o = wcnt_q;

  // The unpack descriptor goes out with the first read of an area (or at once for a fill),
  // so the unpacker knows the area before its first word returns.
  assign ud_push = hd_valid && !iss_pushed_q && ud_in_ready && (hd.fill || rd_grant_i);
  assign hd_pop = hd_valid && (hd.fill ? ud_push : (rd_grant_i && last_word));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_pushed_q <= 1'b0;
      wcnt_q       <= '0;
      outst_q      <= '0;
    end else begin
      if (hd_pop) begin
        iss_pushed_q <= 1'b0;
        wcnt_q       <= '0;
      end else begin
        if (ud_push) begin
          iss_pushed_q <= 1'b1;
        end
        if (rd_grant_i) begin
          wcnt_q <= wcnt_q + IDN_BWORD_W'(1);
        end
      end
      if (rd_grant_i != rsp_valid_i) begin
        outst_q <= rd_grant_i ? outst_q + STG_CW'(1) : outst_q - STG_CW'(1);
      end
    end
  end

  // Read tags in issue order: the slot and whether the read is its area's last word. The
  // responses return in order, so the tag at the head names the response of this cycle.
  // At most STG_DEPTH reads are in flight (room above), so the tag queue never fills.
  typedef struct packed {
    logic      last;
    idn_slot_t slot;
  } rtag_t;

  rtag_t              rt_in;
  rtag_t              rt_out;
  logic               rt_in_ready;
  logic               rt_valid;
  logic  [STG_CW-1:0] rt_cnt;

  assign rt_in = '{last: last_word, slot: hd.slot};

  idn_fifo #(
      .T    (rtag_t),
      .DEPTH(STG_DEPTH)
  ) u_rtag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_grant_i),
      .in_ready_o (rt_in_ready),
      .in_data_i  (rt_in),
      .out_valid_o(rt_valid),
      .out_ready_i(rsp_valid_i),
      .out_data_o (rt_out),
      .count_o    (rt_cnt)
  );

  // The area's last word is in the staging FIFO: nothing of the slot is read again (the
  // descriptor has left the queue), so the slot may be freed.
  assign txr_valid_o = rsp_valid_i && rt_out.last;
  assign txr_slot_o  = rt_out.slot;

  idn_fifo #(
      .T    (idn_chan_txd_t),
      .DEPTH(2)
  ) u_ud (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ud_push),
      .in_ready_o (ud_in_ready),
      .in_data_i  (hd),
      .out_valid_o(ud_valid),
      .out_ready_i(ud_pop),
      .out_data_o (ud),
      .count_o    (ud_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Word staging and unpacking
  // ---------------------------------------------------------------------------------------
  word_t stg;
  logic  stg_valid;
  logic  stg_pop;
  logic  stg_in_ready;

  idn_fifo #(
      .T    (word_t),
      .DEPTH(STG_DEPTH)
  ) u_stg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (stg_in_ready),
      .in_data_i  (rsp_data_i),
      .out_valid_o(stg_valid),
      .out_ready_i(stg_pop),
      .out_data_o (stg),
      .count_o    (stg_cnt)
  );

  typedef struct packed {
    logic [B-1:0][7:0]   dq;
    logic [B-1:0]        be;
    logic                last;
    logic                jump;  // change write column to col before this group
    logic [CH_COL_W-1:0] col;
  } tent_t;

  logic                                     started_q;
  logic  [          CH_AREA_W-1:0]          rem_q;
  logic  [              GRP_W-1:0]          grp_q;
  logic  [                   31:0]          lfsr_q;
  logic  [          CH_AREA_W-1:0]          rem_use;
  logic  [              GRP_W-1:0]          grp_use;
  logic  [                   31:0]          lfsr_use;
  logic  [                  B-1:0][    7:0] ks;
  logic  [                   31:0]          lfsr_next;
  logic  [                GPW-1:0][B*8-1:0] stg_grp;
  logic  [                  B-1:0][    7:0] grp_dq;
  logic                                     sec_end;
  logic                                     go;
  tent_t                                    tq_in;
  logic                                     tq_in_ready;
  tent_t                                    tq_out;
  logic  [$clog2(TXQ_DEPTH+1)-1:0]          tq_cnt;

  assign rem_use  = started_q ? rem_q : ud.nbytes;
  assign grp_use  = started_q ? grp_q : '0;
  assign lfsr_use = started_q ? lfsr_q : ud.seed;
  assign sec_end  = (rem_use <= BEATS_A);
  assign stg_grp  = stg;
  assign grp_dq   = stg_grp[grp_use];

  idn_phy_scr #(
      .BEATS(B)
  ) u_scr (
      .state_i(lfsr_use),
      .ks_o   (ks),
      .next_o (lfsr_next)
  );

  assign go = ud_valid && tq_in_ready && (ud.fill || stg_valid);

  always_comb begin
    for (int unsigned j = 0; j < B; j++) begin
      tq_in.be[j] = (rem_use > CH_AREA_W'(j));
      if (!tq_in.be[j]) begin
        tq_in.dq[j] = 8'h00;
      end else if (ud.fill) begin
        tq_in.dq[j] = 8'hFF;
      end else begin
        tq_in.dq[j] = grp_dq[j] ^ (ud.scr ? ks[j] : 8'h00);
      end
    end
    tq_in.last = ud.last && sec_end;
    tq_in.jump = ud.jump && !started_q;
    tq_in.col  = ud.col;
  end

  assign stg_pop = go && !ud.fill && ((grp_use == GRP_W'(GPW - 1)) || sec_end);
  assign ud_pop  = go && sec_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      grp_q     <= '0;
    end else if (go) begin
      started_q <= !sec_end;
      grp_q     <= stg_pop ? '0 : grp_use + GRP_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      rem_q  <= rem_use - BEATS_A;
      lfsr_q <= lfsr_next;
    end
  end

  idn_fifo #(
      .T    (tent_t),
      .DEPTH(TXQ_DEPTH)
  ) u_tq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (go),
      .in_ready_o (tq_in_ready),
      .in_data_i  (tq_in),
      .out_valid_o(txq_valid_o),
      .out_ready_i(txq_ready_i),
      .out_data_o (tq_out),
      .count_o    (tq_cnt)
  );

  assign txq_dq_o   = tq_out.dq;
  assign txq_be_o   = tq_out.be;
  assign txq_last_o = tq_out.last;
  assign txq_jump_o = tq_out.jump;
  assign txq_col_o  = tq_out.col;

`ifndef SYNTHESIS
  // Reads are issued only with room for their responses.
  a_stg_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> stg_in_ready);
  a_no_rsp_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> (outst_q != '0));
  // The read tags follow the reads in flight one for one.
  a_rtag_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant_i |-> rt_in_ready);
  a_rtag_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rt_valid);
  a_rtag_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rt_cnt) == 32'(outst_q));
  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant_i |-> rd_valid_o);
  a_area_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_valid |-> (hd.nbytes != '0));
  a_txq_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    txq_valid_o && !txq_ready_i |=> txq_valid_o && $stable(
      tq_out
  ));
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o && !rd_grant_i |=> rd_valid_o && $stable(
      {rd_slot_o, rd_word_o}
  ));
  a_txd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    txd_valid_i && !txd_ready_o |=> txd_valid_i && $stable(
      txd_i
  ));
`endif

endmodule
