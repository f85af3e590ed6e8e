// idn_rec: recovery engine. Owns command outcomes.
// Function: per-tag state (idn_rec_pkg::rec_st_t) in an idn_ram_tp of NUM_TAGS words. One
//   read-modify-write per cycle: stage 0 picks an input (command snoop, abort, scheduler
//   event, DMA event, sector result) and reads the tag's word; stage 1 (idn_rec_upd) updates
//   it (forwarding the word written in the previous cycle), writes it back and pushes
//   deliveries and releases, slot frees, retry requests, copyback outcomes and completions
//   into output FIFOs. A read completes once every selected sector is delivered or failed
//   and its data is out; failed sectors with attempts left become a retry request, a done
//   request restores the read level. A read timed out after a sector landed (decode-job
//   snoop) completes after its last sector result. A completion waits for its deliveries'
//   write responses and for the scheduler to take the tag's retry requests; a stopped
//   command sends a release behind its last delivery and completes after RELEASED. XOR: a
//   read with XOR control marks its final sector's delivery (xlast); every accumulate sends
//   its outcome at its completion (xpoison_o), poisoning when it ends in error. Copyback:
//   read half without deliveries or frees, whole-mask retries, the outcome once to cb_o,
//   completion after the DMA's answer and the program's end.
// Latency: 2 cycles from an input to its outputs. Throughput one input per cycle.
// Handshakes: cmd_i and dec_land_i snooped (always accepted); sec_res_i, ev_i, dma_ev_i,
//   deliver_o, free_o, retry_o, cb_o, cpl_req_o valid/ready; err_ev_o and abort_* pulses.
module idn_rec
  import idn_pkg::*;
  import idn_rec_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Command snoop
    input  idn_cmd_t                         cmd_i,
    input  logic                             cmd_valid_i,
    // Decode-job landings of the channels (snoop of the accepted decode jobs)
    input  idn_dec_job_t    [CFG.NUM_CH-1:0] dec_job_i,
    input  logic            [CFG.NUM_CH-1:0] dec_land_i,
    // Codec sector results
    input  idn_sec_res_t                     sec_res_i,
    input  logic                             sec_res_valid_i,
    output logic                             sec_res_ready_o,
    // Scheduler events
    input  idn_op_ev_t                       ev_i,
    input  logic                             ev_valid_i,
    output logic                             ev_ready_o,
    // DMA events
    input  idn_dma_ev_t                      dma_ev_i,
    input  logic                             dma_ev_valid_i,
    output logic                             dma_ev_ready_o,
    // Deliveries to the DMA
    output idn_deliver_t                     deliver_o,
    output logic                             deliver_valid_o,
    input  logic                             deliver_ready_i,
    // Slot frees to the buffer manager
    output idn_free_req_t                    free_o,
    output logic                             free_valid_o,
    input  logic                             free_ready_i,
    // Retry requests to the scheduler
    output idn_retry_req_t                   retry_o,
    output logic                             retry_valid_o,
    input  logic                             retry_ready_i,
    // Copyback outcomes to the scheduler (its ready is constant high; honoured all the same)
    output idn_cb_done_t                     cb_o,
    output logic                             cb_valid_o,
    input  logic                             cb_ready_i,
    // Completions to the front end
    output idn_cpl_req_t                     cpl_req_o,
    output logic                             cpl_req_valid_o,
    input  logic                             cpl_req_ready_i,
    // Error log events
    output idn_err_ev_t                      err_ev_o,
    output logic                             err_ev_valid_o,
    // Control
    input  idn_ctl_t                         ctl_i,
    input  logic                             abort_valid_i,
    input  idn_tag_t                         abort_tag_i,
    // XOR engine outcome of every accumulate (poison when in error), one per completion
    output idn_xor_poison_t                  xpoison_o,
    output logic                             xpoison_valid_o
);

  localparam int unsigned TW = $clog2(CFG.NUM_TAGS);
  localparam int unsigned OQ = 4;  // output FIFO depth
  localparam int unsigned OQ_W = $clog2(OQ + 1);
  if (!idn_cfg_ok(CFG)) begin : g_cfg_check
    $fatal(1, "idn_rec: illegal configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Input queues for the pulse inputs
  // ---------------------------------------------------------------------------------------
  idn_cmd_t cq_data;
  logic cq_valid, cq_pop, cq_ready;
  // An abort carries the count of commands snooped up to its cycle (a command in the same
  // cycle counts): it is taken once the count of commands taken reaches it, before any later
  // command, so the engine sees commands and aborts in arrival order.
  localparam int unsigned MARK_W = 3;  // wraps at 8, above the command queue depth + 1
  typedef struct packed {
    idn_tag_t          tag;
    logic [MARK_W-1:0] mark;
  } rec_abort_t;
  rec_abort_t aq_in, aq_data;
  logic aq_valid, aq_pop, aq_ready;
  logic [MARK_W-1:0] cin_q, cout_q;  // commands snooped, commands taken (wrapping)
  logic ab_first;  // the queued abort is older than every queued command
  logic [$clog2(5)-1:0] cq_cnt;
  logic [$clog2(3)-1:0] aq_cnt;

  idn_fifo #(
      .T    (idn_cmd_t),
      .DEPTH(4)
  ) u_cmd_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cq_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(cq_valid),
      .out_ready_i(cq_pop),
      .out_data_o (cq_data),
      .count_o    (cq_cnt)
  );

  assign aq_in.tag  = abort_tag_i;
  assign aq_in.mark = cin_q + MARK_W'(cmd_valid_i);

  idn_fifo #(
      .T    (rec_abort_t),
      .DEPTH(2)
  ) u_abort_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (abort_valid_i),
      .in_ready_o (aq_ready),
      .in_data_i  (aq_in),
      .out_valid_o(aq_valid),
      .out_ready_i(aq_pop),
      .out_data_o (aq_data),
      .count_o    (aq_cnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cin_q  <= '0;
      cout_q <= '0;
    end else begin
      cin_q  <= cin_q + MARK_W'(cmd_valid_i);
      cout_q <= cout_q + MARK_W'(cq_pop);
    end
  end

  assign ab_first = aq_valid && (aq_data.mark == cout_q);

  // ---------------------------------------------------------------------------------------
  // Stage 0: input choice and state read
  // ---------------------------------------------------------------------------------------
  logic [OQ_W-1:0] dq_cnt, fq_cnt, rq_cnt, pq_cnt, bq_cnt;
  logic room, room_sec, ev_half_q, ev_two, ev_skip;
  logic rel_hold;
  rec_op_e s0_op;
  idn_tag_t s0_tag;

  // The FIFOs a pass may push into have room for the word in stage 1 and this one. Only a
  // sector result pushes a delivery or a free, so the other inputs never wait for the DMA to
  // take deliveries: the DMA's events must flow for its entries to retire and take more.
  // Sector results also wait while a release is requested or presented, so the deliveries
  // ahead of it drain and none is pushed behind it. An abort pass pushes no retry request
  // and no completion (it only marks the command stopped; asserted), so an abort needs no
  // room and is never held behind a command snooped after it. A copyback outcome is pushed
  // only by the passes that may push a completion, so the outcome FIFO joins that check.
  assign room = (32'(rq_cnt) + 2 <= OQ) && (32'(pq_cnt) + 2 <= OQ) && (32'(bq_cnt) + 2 <= OQ);
  assign room_sec = room && (32'(dq_cnt) + 2 <= OQ) && (32'(fq_cnt) + 2 <= OQ) && !rel_hold;
  assign ev_two = ev_i.tag[0] != ev_i.tag[1];
  // Events that change no command: consumed without a state access. SUSPENDED (of kind
  // suspend, with the tags of the program or erase suspended) marks that operation on the
  // die; the other events of a suspend or resume change nothing.
  assign ev_skip = (ev_i.ev == IDN_EV_RESET_DONE) || (ev_i.ev == IDN_EV_RESUMED) ||
                   (((ev_i.kind == IDN_NOP_SUSPEND) || (ev_i.kind == IDN_NOP_RESUME)) &&
                    (ev_i.ev != IDN_EV_SUSPENDED));

  always_comb begin
    s0_op  = REC_OP_NONE;
    s0_tag = cq_data.tag;
    if (ab_first) begin
      s0_op  = REC_OP_ABORT;
      s0_tag = aq_data.tag;
    end else if (cq_valid) begin
      s0_op  = REC_OP_CMD;
      s0_tag = cq_data.tag;
    end else if (!room) begin
      s0_op = REC_OP_NONE;
    end else if (ev_valid_i && !ev_skip) begin
      s0_op  = REC_OP_EV;
      s0_tag = ev_half_q ? ev_i.tag[1] : ev_i.tag[0];
    end else if (dma_ev_valid_i) begin
      s0_op  = REC_OP_DMA;
      s0_tag = dma_ev_i.tag;
    end else if (sec_res_valid_i && room_sec) begin
      s0_op  = REC_OP_SEC;
      s0_tag = sec_res_i.tag;
    end
  end

  assign cq_pop = s0_op == REC_OP_CMD;
  assign aq_pop = s0_op == REC_OP_ABORT;
  assign ev_ready_o      = (ev_valid_i && ev_skip && !cq_valid && !ab_first) ||
                           ((s0_op == REC_OP_EV) && (ev_half_q || !ev_two));
  assign dma_ev_ready_o = s0_op == REC_OP_DMA;
  assign sec_res_ready_o = s0_op == REC_OP_SEC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_half_q <= 1'b0;
    end else if (s0_op == REC_OP_EV) begin
      ev_half_q <= ev_two && !ev_half_q;
    end
  end

  // Stage 1 registers.
  rec_op_e      s1_op_q;
  idn_tag_t     s1_tag_q;
  idn_cmd_t     s1_cmd_q;
  idn_op_ev_t   s1_ev_q;
  logic         s1_half_q;
  idn_dma_ev_t  s1_dma_q;
  idn_sec_res_t s1_sec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_op_q <= REC_OP_NONE;
    end else begin
      s1_op_q <= s0_op;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_op != REC_OP_NONE) begin
      s1_tag_q  <= s0_tag;
      s1_cmd_q  <= cq_data;
      s1_ev_q   <= ev_i;
      s1_half_q <= ev_half_q;
      s1_dma_q  <= dma_ev_i;
      s1_sec_q  <= sec_res_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tag state RAM with forwarding of the last write
  // ---------------------------------------------------------------------------------------
  rec_st_t rd_word, wr_word, wr_word_q, cur;
  logic wr_en, wr_v_q;
  idn_tag_t wr_tag_q;

  idn_ram_tp #(
      .WIDTH($bits(rec_st_t)),
      .DEPTH(CFG.NUM_TAGS)
  ) u_state (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(TW'(s1_tag_q)),
      .wr_data_i(wr_word),
      .rd_en_i  (s0_op != REC_OP_NONE),
      .rd_addr_i(TW'(s0_tag)),
      .rd_data_o(rd_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_v_q <= 1'b0;
    end else begin
      wr_v_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      wr_tag_q  <= s1_tag_q;
      wr_word_q <= wr_word;
    end
  end

  // The valid bit of each tag is kept in flops (reset), not taken from the RAM, which is not
  // initialized: an input for a tag never used since reset must find it idle (an abort of
  // an idle tag, for instance, releases the tag in the DMA).
  logic [CFG.NUM_TAGS-1:0] vld_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vld_q <= '0;
    end else if (wr_en) begin
      vld_q[TW'(s1_tag_q)] <= wr_word.valid;
    end
  end

  always_comb begin
    cur       = (wr_v_q && (wr_tag_q == s1_tag_q)) ? wr_word_q : rd_word;
    cur.valid = vld_q[TW'(s1_tag_q)];
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: update
  // ---------------------------------------------------------------------------------------
  idn_deliver_t   dlv;
  idn_free_req_t  fre;
  idn_retry_req_t rtr;
  idn_cpl_req_t   cpl;
  logic dlv_push, fre_push, rtr_push, cpl_push, err_push;
  idn_err_ev_t     err;
  idn_cb_done_t    cbo;
  logic            cb_push;
  idn_xor_poison_t xp;
  logic            xp_push;
  logic rel_set, rel_pend;
  logic landed_s1;  // the tag in stage 1 has a landed sector (see Landed sectors)
  rec_st_t nx;

  idn_rec_upd #(
      .CFG(CFG)
  ) u_upd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .op_i      (s1_op_q),
      .tag_i     (s1_tag_q),
      .cur_i     (cur),
      .cmd_i     (s1_cmd_q),
      .ev_i      (s1_ev_q),
      .half_i    (s1_half_q),
      .dma_i     (s1_dma_q),
      .sec_i     (s1_sec_q),
      .faddr_en_i(ctl_i.opt[IDN_OPT_RETRY_FADDR].en),
      .rel_pend_i(rel_pend),
      .landed_i  (landed_s1),
      .nx_o      (nx),
      .dlv_o     (dlv),
      .dlv_push_o(dlv_push),
      .rel_set_o (rel_set),
      .fre_o     (fre),
      .fre_push_o(fre_push),
      .rtr_o     (rtr),
      .rtr_push_o(rtr_push),
      .cpl_o     (cpl),
      .cpl_push_o(cpl_push),
      .err_push_o(err_push),
      .err_o     (err),
      .cb_o      (cbo),
      .cb_push_o (cb_push),
      .xp_o      (xp),
      .xp_push_o (xp_push)
  );

  // XOR outcome, one per cycle (a completion), registered; the engine takes it in its cycle
  // (a port of its own), so nothing queues it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xpoison_valid_o <= 1'b0;
      xpoison_o       <= '0;
    end else begin
      xpoison_valid_o <= xp_push;
      xpoison_o       <= xp;
    end
  end

  assign wr_en = s1_op_q != REC_OP_NONE;

  // ---------------------------------------------------------------------------------------
  // Landed sectors
  // ---------------------------------------------------------------------------------------
  // One bit per tag: a decode job of the tag's current read attempt was accepted (a sector
  // landed, or a cut sector got its dropped job), so every selected sector of the attempt
  // will have a result. A read that times out with the bit set completes only after its
  // last result. The snoop is registered once; stage 1 ORs the registered landings with
  // the bit, so a landing is seen two cycles after its handshake. A TIMEOUT event leaves the
  // channel after the landings before it, passes the scheduler and stage 0 (at least two
  // cycles), so the landings of the attempt before its TIMEOUT are all seen. The bit is
  // cleared when the tag's command is snooped and when a retry attempt starts (every
  // decode job of the previous attempt has then had its result); a landing in the same
  // cycle wins, so a result can be waited for but never missed.
  logic     [  CFG.NUM_CH-1:0] land_q;
  idn_tag_t [  CFG.NUM_CH-1:0] land_tag_q;
  logic     [CFG.NUM_TAGS-1:0] landed_q;
  logic     [CFG.NUM_TAGS-1:0] land_set_vec;
  logic     [CFG.NUM_TAGS-1:0] land_clr_vec;
  logic                        land_clr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q <= '0;
    end else begin
      land_q <= dec_land_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      if (dec_land_i[c]) begin
        land_tag_q[c] <= dec_job_i[c].tag;
      end
    end
  end

  always_comb begin
    land_set_vec = '0;
    landed_s1    = landed_q[TW'(s1_tag_q)];
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      if (land_q[c]) begin
        land_set_vec[TW'(land_tag_q[c])] = 1'b1;
        if (TW'(land_tag_q[c]) == TW'(s1_tag_q)) landed_s1 = 1'b1;
      end
    end
  end

  assign land_clr     = (s1_op_q == REC_OP_CMD) || (rtr_push && !rtr.done);
  assign land_clr_vec = land_clr ? (CFG.NUM_TAGS'(1) << TW'(s1_tag_q)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      landed_q <= (landed_q & ~land_clr_vec) | land_set_vec;
    end
  end
  assign wr_word = nx;

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  logic dq_ready, fq_ready, rq_ready, pq_ready, bq_ready;
  idn_cpl_req_t pq_data;
  logic pq_valid;
  idn_deliver_t dq_data;
  logic dq_valid, dq_pop;

  // Releases: one bit per tag requested, sent one at a time on the delivery port once the
  // delivery FIFO is empty and no delivery is being pushed (every delivery pushed before the
  // request has then been taken by the DMA). A release is held until taken; the FIFO's
  // output is presented only while no release is.
  logic [CFG.NUM_TAGS-1:0] rel_vec_q;
  logic [CFG.NUM_TAGS-1:0] rel_set_vec;
  logic [CFG.NUM_TAGS-1:0] rel_start_vec;
  logic [TW-1:0] rel_pick;
  logic rel_none, rel_start, rel_v_q;
  idn_tag_t rel_tag_q;

  idn_lzc #(
      .WIDTH(CFG.NUM_TAGS)
  ) u_rel_pick (
      .in_i   (rel_vec_q),
      .cnt_o  (rel_pick),
      .empty_o(rel_none)
  );

  assign rel_start     = !rel_none && !rel_v_q && (dq_cnt == '0) && !dlv_push;
  assign rel_set_vec   = rel_set ? (CFG.NUM_TAGS'(1) << TW'(s1_tag_q)) : '0;
  assign rel_start_vec = rel_start ? (CFG.NUM_TAGS'(1) << rel_pick) : '0;
  assign rel_hold      = !rel_none || rel_v_q;
  // A request that finds its tag's bit set and not being sent merges with it.
  assign rel_pend      = rel_vec_q[TW'(s1_tag_q)] && !(rel_start && (rel_pick == TW'(s1_tag_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_vec_q <= '0;
      rel_v_q   <= 1'b0;
    end else begin
      rel_vec_q <= (rel_vec_q & ~rel_start_vec) | rel_set_vec;
      if (rel_start) begin
        rel_v_q <= 1'b1;
      end else if (deliver_ready_i) begin
        rel_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_start) begin
      rel_tag_q <= idn_tag_t'(rel_pick);
    end
  end

  always_comb begin
    deliver_o       = dq_data;
    deliver_valid_o = dq_valid;
    if (rel_v_q) begin
      deliver_o          = '0;
      deliver_o.tag      = rel_tag_q;
      deliver_o.stop_end = 1'b1;
      deliver_valid_o    = 1'b1;
    end
  end
  assign dq_pop = deliver_ready_i && !rel_v_q;

  idn_fifo #(
      .T    (idn_deliver_t),
      .DEPTH(OQ)
  ) u_deliver_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dlv_push),
      .in_ready_o (dq_ready),
      .in_data_i  (dlv),
      .out_valid_o(dq_valid),
      .out_ready_i(dq_pop),
      .out_data_o (dq_data),
      .count_o    (dq_cnt)
  );

  idn_fifo #(
      .T    (idn_free_req_t),
      .DEPTH(OQ)
  ) u_free_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fre_push),
      .in_ready_o (fq_ready),
      .in_data_i  (fre),
      .out_valid_o(free_valid_o),
      .out_ready_i(free_ready_i),
      .out_data_o (free_o),
      .count_o    (fq_cnt)
  );

  idn_fifo #(
      .T    (idn_retry_req_t),
      .DEPTH(OQ)
  ) u_retry_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rtr_push),
      .in_ready_o (rq_ready),
      .in_data_i  (rtr),
      .out_valid_o(retry_valid_o),
      .out_ready_i(retry_ready_i),
      .out_data_o (retry_o),
      .count_o    (rq_cnt)
  );

  // Copyback outcomes: at most one per copyback, pushed in the pass that decides it.
  idn_fifo #(
      .T    (idn_cb_done_t),
      .DEPTH(OQ)
  ) u_cb_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cb_push),
      .in_ready_o (bq_ready),
      .in_data_i  (cbo),
      .out_valid_o(cb_valid_o),
      .out_ready_i(cb_ready_i),
      .out_data_o (cb_o),
      .count_o    (bq_cnt)
  );

  idn_fifo #(
      .T    (idn_cpl_req_t),
      .DEPTH(OQ)
  ) u_cpl_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_push),
      .in_ready_o (pq_ready),
      .in_data_i  (cpl),
      .out_valid_o(pq_valid),
      .out_ready_i(cpl_req_valid_o && cpl_req_ready_i),
      .out_data_o (pq_data),
      .count_o    (pq_cnt)
  );

  // Retry requests not yet taken by the scheduler's port, one bit per tag: set when one is
  // pushed, cleared when the port takes it (a push of the tag in the same cycle wins; a tag
  // has at most one request in the FIFO). A done request without restore is pushed in the
  // same pass as its command's completion, and the port reads the die of the request when it
  // takes it: the completion is presented only once that bit is clear, so the tag cannot be
  // reused (through the front end) before the port has read the die of its done request.
  // The port is always ready, so a completion waits at most the FIFO's depth in cycles. The
  // bit of a presented completion's tag cannot be set again before it is taken: the tag has
  // no command until its completion has been written.
  logic [CFG.NUM_TAGS-1:0] rt_wait_q;
  logic [CFG.NUM_TAGS-1:0] rt_set_vec;
  logic [CFG.NUM_TAGS-1:0] rt_clr_vec;

  assign rt_set_vec = rtr_push ? (CFG.NUM_TAGS'(1) << TW'(s1_tag_q)) : '0;
  assign rt_clr_vec = (retry_valid_o && retry_ready_i) ?
                      (CFG.NUM_TAGS'(1) << TW'(retry_o.tag)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_wait_q <= '0;
    end else begin
      rt_wait_q <= (rt_wait_q & ~rt_clr_vec) | rt_set_vec;
    end
  end

  assign cpl_req_o       = pq_data;
  assign cpl_req_valid_o = pq_valid && !rt_wait_q[TW'(pq_data.tag)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ev_valid_o <= 1'b0;
    end else begin
      err_ev_valid_o <= err_push && (s1_op_q == REC_OP_EV);
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_push) begin
      err_ev_o <= err;
    end
  end

  logic unused;
  assign unused = ^{cq_cnt, aq_cnt};

`ifndef SYNTHESIS
  a_cmd_q_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> cq_ready);
  a_abort_q_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_valid_i |-> aq_ready);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dlv_push && !dq_ready) && !(fre_push && !fq_ready) && !(rtr_push && !rq_ready) &&
    !(cpl_push && !pq_ready) && !(cb_push && !bq_ready));
  a_deliver_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deliver_valid_o && !deliver_ready_i |=> deliver_valid_o && $stable(
      deliver_o
  ));
  a_cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_o && !cpl_req_ready_i |=> cpl_req_valid_o && $stable(
      cpl_req_o
  ));
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ));
  a_release_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_v_q |-> !dq_valid)
  else $error("idn_rec: a release presented beside a queued delivery");
  // A sector lands only for a tag with a command: a landing after the completion would mean
  // a result that can reach a later command of the tag.
  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_land_chk
    a_land_has_cmd :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      land_q[c] |-> vld_q[TW'(land_tag_q[c])] ||
                    ((s1_op_q == REC_OP_CMD) && (TW'(s1_tag_q) == TW'(land_tag_q[c]))))
    else $error("idn_rec: a sector landed for a tag with no command");
  end
  // Arrival order of the pulse inputs: an abort waits only for commands snooped before it.
  a_abort_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aq_valid && !ab_first |-> cq_valid)
  else $error("idn_rec: an abort waits with no older command queued");
  // An abort needs no room in the output FIFOs: its pass pushes no retry or completion.
  a_abort_pushes_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (s1_op_q == REC_OP_ABORT) |-> !rtr_push && !cpl_push && !cb_push)
  else $error("idn_rec: an abort pass pushed a retry request, an outcome or a completion");
  // Completion order, checked against a record kept apart from the gate: the tag of every
  // done request without restore, from its push to its handshake at the scheduler's port.
  // No completion of such a tag is presented in between.
  logic [CFG.NUM_TAGS-1:0] dn_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dn_out_q <= '0;
    end else begin
      if (retry_valid_o && retry_ready_i) dn_out_q[TW'(retry_o.tag)] <= 1'b0;
      if (rtr_push && rtr.done && !rtr.restore) dn_out_q[TW'(s1_tag_q)] <= 1'b1;
    end
  end
  a_cpl_after_done_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_o |-> !dn_out_q[TW'(cpl_req_o.tag)])
  else
    $error(
        "idn_rec: completion of tag %0d presented before the port took its done request",
        cpl_req_o.tag
    );
  // A tag's next command is snooped only after its completion was taken and its retry
  // requests were taken by the port: every unit has then dropped the tag's previous command.
  logic [CFG.NUM_TAGS-1:0] cpl_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_out_q <= '0;
    end else begin
      if (cpl_req_valid_o && cpl_req_ready_i) cpl_out_q[TW'(cpl_req_o.tag)] <= 1'b0;
      if (cpl_push) cpl_out_q[TW'(s1_tag_q)] <= 1'b1;
    end
  end
  a_cmd_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> !cpl_out_q[TW'(cmd_i.tag)] && !rt_wait_q[TW'(cmd_i.tag)])
  else
    $error(
        "idn_rec: command of tag %0d snooped before its previous completion was taken", cmd_i.tag
    );
  a_cb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cb_valid_o && !cb_ready_i |=> cb_valid_o && $stable(
      cb_o
  ));
  // Copyback, checked against records kept apart from the state word: the tags holding a
  // copyback (from its snoop to its completion push) and the tags whose outcome was pushed
  // since their last snoop. The outcome is pushed at most once per copyback and only for a
  // copyback, never into a full FIFO; no delivery or slot free is pushed for a copyback's
  // tag. (idn_rec_upd checks that a copyback completes only after its outcome, or with its
  // read entry cut while queued.)
  logic [CFG.NUM_TAGS-1:0] cb_tag_q;
  logic [CFG.NUM_TAGS-1:0] cb_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_tag_q <= '0;
      cb_out_q <= '0;
    end else begin
      if (cpl_push) cb_tag_q[TW'(s1_tag_q)] <= 1'b0;
      if (cb_push) cb_out_q[TW'(s1_tag_q)] <= 1'b1;
      if (s1_op_q == REC_OP_CMD) begin
        cb_tag_q[TW'(s1_tag_q)] <= s1_cmd_q.kind == IDN_NOP_COPYBACK;
        cb_out_q[TW'(s1_tag_q)] <= 1'b0;
      end
    end
  end
  a_cb_outcome_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cb_push |-> cb_tag_q[TW'(s1_tag_q)] && !cb_out_q[TW'(s1_tag_q)] && (cbo.tag == s1_tag_q))
  else $error("idn_rec: copyback outcome of tag %0d pushed twice or for no copyback", s1_tag_q);
  a_cb_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cb_push |-> bq_ready)
  else $error("idn_rec: copyback outcome FIFO overflow");
  a_cb_no_dlv_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dlv_push || fre_push) |-> !cb_tag_q[TW'(s1_tag_q)])
  else $error("idn_rec: a delivery or slot free pushed for copyback tag %0d", s1_tag_q);
  a_retry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_valid_o && !retry_ready_i |=> retry_valid_o && $stable(
      retry_o
  ));
`endif

endmodule
