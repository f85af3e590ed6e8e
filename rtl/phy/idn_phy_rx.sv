// idn_phy_rx: receive path of the PHY adapter (die data output towards the buffer).
// Function: matches each returned PHY cycle to the data-out request that asked for it
//   (request tag FIFO), hands status, ID and feature bytes to the sequencer, and queues
//   sector bytes in the credited receive FIFO. From the FIFO, per cycle: counts the zero
//   bits of the raw bytes, descrambles (LFSR reloaded with the sector seed on the sector's
//   first cycle), packs the groups of BEATS bytes into buffer words (last word zero
//   padded) and queues the words for the buffer. When the last word of a sector has been
//   accepted by the buffer, a decode job is queued. Every selected sector of a read gets
//   exactly one decode job, so the recovery engine sees one result per sector and frees
//   every slot: a sector cut by an abort is closed, once the bytes requested for it have
//   drained, by one more word (its partial word) carrying a dropped job; a sector whose
//   data output the sequencer discarded (its plane cut) comes as a drop descriptor and
//   gets a dropped job on a word 0 write of its slot (the slot is the aborted read's
//   own); the job of a tag aborted since its last operation started on this channel is
//   marked dropped. The cut count keeps the busy output up until each cut sector closed.
// Latency: return to receive FIFO 1 cycle; FIFO to word queue 1 cycle.
// Handshakes: request tags push only (never full: at most IDN_PHY_LAT_MAX + 2 cycles in
//   flight); receive FIFO credited (one credit pulse per entry popped); descriptors,
//   words and decode jobs valid/ready.
module idn_phy_rx #(
    parameter  idn_pkg::idn_cfg_t CFG      = idn_pkg::IDN_CFG_DATACENTER,
    parameter  int unsigned       CH       = 0,
    parameter  int unsigned       RX_DEPTH = 16,
    parameter  type               wrd_t    = logic,
    localparam int unsigned       B        = CFG.PHY_BEATS
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Data-out requests as they leave for the PHY
    input  logic                                     req_valid_i,
    input  logic                                     req_seq_i,
    input  logic                                     req_first_i,
    input  logic                                     req_last_i,
    // Registered PHY return
    input  logic                        [B-1:0]      ret_valid_i,
    input  logic                        [B-1:0][7:0] ret_dq_i,
    output logic                                     outstanding_o,
    // Sequencer side
    output logic                                     rxs_valid_o,
    output logic                        [B-1:0][7:0] rxs_dq_o,
    output logic                                     credit_o,
    input  logic                                     cut_i,
    output logic                                     busy_o,
    input  idn_chan_pkg::idn_chan_rxd_t              rxd_i,
    input  logic                                     rxd_valid_i,
    output logic                                     rxd_ready_o,
    // Sectors whose data output was discarded (plane cut by an abort)
    input  idn_chan_pkg::idn_chan_rxd_t              drop_i,
    input  logic                                     drop_valid_i,
    output logic                                     drop_ready_o,
    // Buffer words (to the PHY adapter's buffer port)
    output wrd_t                                     wrd_o,
    output logic                                     wrd_valid_o,
    input  logic                                     wrd_ready_i,
    // Decode job of a sector whose last word the buffer accepted
    input  logic                                     job_push_i,
    input  logic                                     job_pend_i,       // a job word in the request
    input  idn_pkg::idn_dec_job_t                    job_i,
    // Decode jobs
    output idn_pkg::idn_dec_job_t                    dec_job_o,
    output logic                                     dec_job_valid_o,
    input  logic                                     dec_job_ready_i,
    output logic                                     dec_room_o,
    // Abort list maintenance
    input  logic                                     abort_valid_i,
    input  idn_pkg::idn_tag_t                        abort_tag_i,
    input  logic                                     op_new_valid_i,
    input  idn_pkg::idn_tag_t           [  1:0]      op_new_tag_i
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned WB = CFG.AXI_DW / 8;  // bytes per buffer word
  localparam int unsigned GPW = WB / B;  // beat groups per buffer word
  localparam int unsigned GRP_W = (GPW > 1) ? $clog2(GPW) : 1;
  localparam int unsigned TAG_DEPTH = IDN_PHY_LAT_MAX + 4;
  localparam int unsigned DEC_DEPTH = 4;
  localparam int unsigned DEC_CW = $clog2(DEC_DEPTH + 1) + 1;
  localparam int unsigned ABORT_N = 4;  // recently aborted tags remembered
  localparam int unsigned POP_W = $clog2(8 * B + 1);

  if (WB % B != 0) begin : g_check_word
    $fatal(1, "idn_phy_rx: the buffer word must hold a whole number of PHY cycles");
  end

  // ---------------------------------------------------------------------------------------
  // Request tags: one entry per data-out cycle in flight, popped by its return.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic seq;
    logic first;
    logic last;
  } rtag_t;

  rtag_t                           rtag_in;
  rtag_t                           rtag_out;
  logic                            rtag_in_ready;
  logic                            rtag_out_valid;
  logic  [$clog2(TAG_DEPTH+1)-1:0] rtag_cnt;
  logic                            ret_any;

  assign rtag_in = '{seq: req_seq_i, first: req_first_i, last: req_last_i};
  assign ret_any = |ret_valid_i;

  idn_fifo #(
      .T    (rtag_t),
      .DEPTH(TAG_DEPTH)
  ) u_rtag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i),
      .in_ready_o (rtag_in_ready),
      .in_data_i  (rtag_in),
      .out_valid_o(rtag_out_valid),
      .out_ready_i(ret_any),
      .out_data_o (rtag_out),
      .count_o    (rtag_cnt)
  );

  assign outstanding_o = (rtag_cnt != '0);
  assign rxs_valid_o   = ret_any && rtag_out.seq;
  assign rxs_dq_o      = ret_dq_i;

  // ---------------------------------------------------------------------------------------
  // Receive FIFO (credited: the sequencer holds one credit per free entry)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [B-1:0][7:0] dq;
    logic [B-1:0]      be;
    logic              first;
    logic              last;
  } rent_t;

  rent_t rf_in;
  rent_t rf_out;
  logic rf_push;
  logic rf_in_ready;
  logic rf_out_valid;
  logic rf_pop;
  logic [$clog2(RX_DEPTH+1)-1:0] rf_cnt;

  assign rf_push = ret_any && !rtag_out.seq;
  assign rf_in   = '{dq: ret_dq_i, be: ret_valid_i, first: rtag_out.first, last: rtag_out.last};

  idn_fifo #(
      .T    (rent_t),
      .DEPTH(RX_DEPTH)
  ) u_rf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rf_push),
      .in_ready_o (rf_in_ready),
      .in_data_i  (rf_in),
      .out_valid_o(rf_out_valid),
      .out_ready_i(rf_pop),
      .out_data_o (rf_out),
      .count_o    (rf_cnt)
  );

  assign credit_o = rf_pop;

  // ---------------------------------------------------------------------------------------
  // Sector state: descriptor of the open sector, LFSR, zero count, word assembly.
  // ---------------------------------------------------------------------------------------
  idn_chan_rxd_t                            cur_q;
  logic                                     open_q;
  logic          [           31:0]          lfsr_q;
  logic          [ IDN_ZCNT_W-1:0]          zcnt_q;
  logic          [IDN_BWORD_W-1:0]          widx_q;
  logic          [      GRP_W-1:0]          grp_q;
  logic          [        GPW-1:0][B*8-1:0] wbuf_q;
  logic          [            1:0]          cut_n_q;  // cut sectors not yet closed

  idn_chan_rxd_t                            sec;  // descriptor in use this cycle
  idn_chan_rxd_t                            wsec;  // descriptor of the word out
  logic          [           31:0]          lfsr_use;
  logic          [          B-1:0][    7:0] ks;
  logic          [           31:0]          lfsr_next;
  logic          [          B-1:0][    7:0] clear;  // descrambled bytes, unreturned beats zero
  logic          [        B*8-1:0]          zero_bits;
  logic          [      POP_W-1:0]          zeros;
  logic          [ IDN_ZCNT_W-1:0]          zcnt_sum;
  logic          [        GPW-1:0][B*8-1:0] wnext;
  logic                                     word_end;
  logic                                     flush;  // close the open (cut) sector now
  logic                                     flush_take;
  logic                                     flush_hold_q;
  logic                                     drop_hold_q;
  logic                                     rf_blk;
  logic                                     rf_wrd_valid;
  logic                                     drop_sel;

  assign sec      = rf_out.first ? rxd_i : cur_q;
  assign lfsr_use = rf_out.first ? rxd_i.seed : lfsr_q;

  idn_phy_scr #(
      .BEATS(B)
  ) u_scr (
      .state_i(lfsr_use),
      .ks_o   (ks),
      .next_o (lfsr_next)
  );

  always_comb begin
    for (int unsigned j = 0; j < B; j++) begin
      clear[j] = rf_out.be[j] ? (rf_out.dq[j] ^ (sec.scr ? ks[j] : 8'h00)) : 8'h00;
      zero_bits[8*j+:8] = rf_out.be[j] ? ~rf_out.dq[j] : 8'h00;
    end
  end

  // Zero bits of the cycle: a balanced popcount tree over the raw bits (8 * B is a power
  // of two: each level adds pairs of the level below).
  always_comb begin
    logic [8*B-1:0][POP_W-1:0] lvl;
    for (int unsigned k = 0; k < 8 * B; k++) begin
      lvl[k] = POP_W'(zero_bits[k]);
    end
    for (int unsigned n = 8 * B; n > 1; n = n / 2) begin
      for (int unsigned k = 0; k < n / 2; k++) begin
        lvl[k] = lvl[2*k] + lvl[2*k+1];
      end
    end
    zeros = lvl[0];
  end

  assign zcnt_sum = (rf_out.first ? '0 : zcnt_q) + IDN_ZCNT_W'(zeros);

  // Word assembly: groups fill the word in order; a new word starts from zero, so the
  // pad bytes after a sector's last byte are zero.
  always_comb begin
    wnext = (rf_out.first || (grp_q == '0)) ? '0 : wbuf_q;
    wnext[rf_out.first?'0 : grp_q] = clear;
  end

  assign word_end = rf_out.last || ((rf_out.first ? '0 : grp_q) == GRP_W'(GPW - 1));

  // A sector still open when the next sector's first cycle reaches the head was cut (a
  // sector not cut pops its last cycle before the next one starts); with a cut pending, a
  // sector still open once nothing is in flight or queued is the cut one. Either way its
  // bytes requested before the cut have all been popped, so the closing word is the
  // sector's last write.
  // A word presented and not taken is presented again the next cycle (flush_hold_q,
  // drop_hold_q), so the word output keeps the valid/ready rule.
  assign flush = open_q && !drop_hold_q &&
                 (flush_hold_q || (rf_out_valid ? rf_out.first
                                                : ((cut_n_q != '0) && (rtag_cnt == '0))));
  assign flush_take = flush && wrd_ready_i;
  assign rf_blk = flush || drop_hold_q;

  // Pop an entry when its descriptor is known and its word (if it completes one) fits.
  assign rf_pop = rf_out_valid && !rf_blk && (!rf_out.first || rxd_valid_i) &&
                  (!word_end || wrd_ready_i);
  assign rxd_ready_o = rf_out_valid && !rf_blk && rf_out.first && (!word_end || wrd_ready_i);
  assign rf_wrd_valid = rf_out_valid && !rf_blk && word_end && (!rf_out.first || rxd_valid_i);
  // A discarded sector's word goes when neither the FIFO nor a closing word has one.
  assign drop_sel = drop_valid_i && (drop_hold_q || (!flush && !rf_wrd_valid));
  assign drop_ready_o = drop_sel && wrd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_hold_q <= 1'b0;
      drop_hold_q  <= 1'b0;
    end else begin
      flush_hold_q <= flush && !wrd_ready_i;
      drop_hold_q  <= drop_sel && !wrd_ready_i;
    end
  end

  // Buffer word out, with the decode job of the sector on its last word; or the closing
  // word of a cut sector; or the word 0 write of a discarded sector. The last two carry a
  // dropped job.
  // Descriptor of the word out: the closing word belongs to the open sector (the head may
  // already be the next sector's first cycle), the discarded sector's word to its drop
  // descriptor.
  always_comb begin
    wsec = sec;
    if (flush) begin
      wsec = cur_q;
    end else if (drop_sel) begin
      wsec = drop_i;
    end
  end

  // The word out takes no scrambler state and no drop flag from its descriptor.
  logic wsec_unused;
  assign wsec_unused = ^{wsec.seed, wsec.scr, wsec.drop};

  always_comb begin
    wrd_valid_o        = rf_wrd_valid || flush || drop_sel;
    wrd_o              = '0;
    wrd_o.data         = wnext;
    wrd_o.slot         = wsec.slot;
    wrd_o.word         = rf_out.first ? '0 : widx_q;
    wrd_o.job_v        = rf_out.last;
    wrd_o.job.slot     = wsec.slot;
    wrd_o.job.tag      = wsec.tag;
    wrd_o.job.sect     = wsec.sect;
    wrd_o.job.t        = wsec.t;
    wrd_o.job.zero_cnt = zcnt_sum;
    wrd_o.job.atag     = wsec.atag;
    wrd_o.job.ch       = IDN_CH_W'(CH);
    wrd_o.job.raw      = wsec.raw;
    if (flush) begin
      wrd_o.data         = (grp_q == '0) ? '0 : wbuf_q;
      wrd_o.word         = widx_q;
      wrd_o.job_v        = 1'b1;
      wrd_o.job.zero_cnt = zcnt_q;
      wrd_o.job.drop     = 1'b1;
    end else if (drop_sel) begin
      wrd_o.data         = '0;
      wrd_o.word         = '0;
      wrd_o.job_v        = 1'b1;
      wrd_o.job.zero_cnt = '0;
      wrd_o.job.drop     = 1'b1;
    end
  end

  assign busy_o = (rtag_cnt != '0) || (cut_n_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      grp_q   <= '0;
      widx_q  <= '0;
      cut_n_q <= '0;
    end else begin
      if (rf_pop) begin
        open_q <= !rf_out.last;
        grp_q  <= word_end ? '0 : (rf_out.first ? GRP_W'(1) : grp_q + GRP_W'(1));
        if (word_end) begin
          widx_q <= (rf_out.first ? '0 : widx_q) + IDN_BWORD_W'(1);
        end else if (rf_out.first) begin
          widx_q <= '0;
        end
      end else if (flush_take) begin
        open_q <= 1'b0;
        grp_q  <= '0;
      end
      // A cut sector may also close at the next sector's first cycle (no cut pending then
      // if its pulse is still to come: the count does not go below zero).
      if (cut_i && !(flush_take && (cut_n_q != '0))) begin
        cut_n_q <= cut_n_q + 2'd1;
      end else if (!cut_i && flush_take && (cut_n_q != '0)) begin
        cut_n_q <= cut_n_q - 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_pop) begin
      lfsr_q <= lfsr_next;
      zcnt_q <= zcnt_sum;
      wbuf_q <= wnext;
      if (rf_out.first) begin
        cur_q <= rxd_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Abort list and decode job queue
  // ---------------------------------------------------------------------------------------
  idn_tag_t     [            ABORT_N-1:0] ab_tag_q;
  logic         [            ABORT_N-1:0] ab_v_q;
  logic         [    $clog2(ABORT_N)-1:0] ab_ptr_q;
  logic                                   job_drop;
  idn_dec_job_t                           job_mk;  // job_i with the drop of an aborted tag
  logic                                   dec_in_ready;
  logic         [$clog2(DEC_DEPTH+1)-1:0] dec_cnt;
  logic         [             DEC_CW-1:0] dec_used;  // queued jobs and the job word in the request

  always_comb begin
    job_drop = 1'b0;
    for (int unsigned i = 0; i < ABORT_N; i++) begin
      job_drop |= ab_v_q[i] && (ab_tag_q[i] == job_i.tag);
    end
    job_mk      = job_i;
    job_mk.drop = job_i.drop || job_drop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_v_q   <= '0;
      ab_ptr_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ABORT_N; i++) begin
        if (op_new_valid_i &&
            ((ab_tag_q[i] == op_new_tag_i[0]) || (ab_tag_q[i] == op_new_tag_i[1]))) begin
          ab_v_q[i] <= 1'b0;
        end
      end
      if (abort_valid_i) begin
        ab_v_q[ab_ptr_q] <= 1'b1;
        ab_ptr_q         <= ab_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_valid_i) begin
      ab_tag_q[ab_ptr_q] <= abort_tag_i;
    end
  end

  idn_fifo #(
      .T    (idn_dec_job_t),
      .DEPTH(DEC_DEPTH)
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_push_i),
      .in_ready_o (dec_in_ready),
      .in_data_i  (job_mk),
      .out_valid_o(dec_job_valid_o),
      .out_ready_i(dec_job_ready_i),
      .out_data_o (dec_job_o),
      .count_o    (dec_cnt)
  );

  // Room for one more job word: the queue has a free entry beyond the one kept for the job
  // word in the buffer request (queued when the buffer accepts it).
  assign dec_used   = {1'b0, dec_cnt} + DEC_CW'(job_pend_i);
  assign dec_room_o = dec_used < DEC_CW'(DEC_DEPTH);

`ifndef SYNTHESIS
  // Requests never exceed the tag FIFO: the PHY latency bounds the cycles in flight.
  a_rtag_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> rtag_in_ready);
  // Every returned cycle was requested.
  a_ret_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_any |-> rtag_out_valid);
  // Returned beats are contiguous from beat 0, as requested.
  a_ret_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_any |-> ((ret_valid_i & (ret_valid_i + 1'b1)) == '0));
  // Credits guarantee room for every returned sector byte.
  a_rf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rf_push |-> rf_in_ready);
  // A first cycle opens a sector only when none is open; other cycles need an open one.
  a_rx_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_pop |-> (rf_out.first ? !open_q : open_q));
  // Decode jobs are pushed only with room (the word is held until there is), and every job
  // word in the buffer request has a free entry kept for it.
  a_dec_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push_i |-> dec_in_ready);
  a_dec_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_used <= DEC_CW'(DEC_DEPTH));
  // A cut pulse comes once per sector cut: at most two are open (one per plane).
  a_cut_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_i |-> (cut_n_q != 2'd3));
  a_drop_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_valid_i && !drop_ready_o |=> drop_valid_i && $stable(
      drop_i
  ));
  a_dec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_job_valid_o && !dec_job_ready_i |=> dec_job_valid_o && $stable(
      dec_job_o
  ));
  a_wrd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrd_valid_o && !wrd_ready_i |=> wrd_valid_o && $stable(
      wrd_o
  ));
  a_rxd_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rxd_valid_i && !rxd_ready_o |=> rxd_valid_i && $stable(
      rxd_i
  ));
`endif

endmodule
