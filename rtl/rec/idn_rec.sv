// idn_rec: recovery engine. Owns command outcomes.
// Function: per-tag state (kind, selected, pending, failed and erased sector masks, deliveries
//   sent and acknowledged, corrected bits, retries, policy, flags and status) in an
//   idn_ram_tp of NUM_TAGS words. One read-modify-write per cycle: stage 0 picks an input
//   (command snoop, abort, scheduler event, DMA event, sector result) and reads the tag's
//   word; stage 1 updates it (forwarding the word written in the previous cycle, which the
//   RAM does not return), writes it back and pushes deliveries, slot frees, retry requests
//   and completions into output FIFOs. A read completes once every selected sector is
//   delivered or failed and its data is out; failed sectors with attempts left go back to
//   the scheduler as a retry request (table entry first + attempt), and a done request
//   restores the default read level at the end (the completion waits for that restore). A
//   completion waits for the write responses of all delivered sectors, or, once an abort or
//   an AXI error stopped the command, for DRAINED. An AXI error stops deliveries and
//   completes after DRAINED (a program also after the scheduler's CUT, in either order).
// Latency: 2 cycles from an input to its outputs. Throughput one input per cycle.
// Handshakes: cmd_i snooped (always accepted); sec_res_i, ev_i, dma_ev_i, deliver_o, free_o,
//   retry_o, cpl_req_o valid/ready; err_ev_o and abort_* pulses.
module idn_rec
  import idn_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Command snoop
    input  idn_cmd_t       cmd_i,
    input  logic           cmd_valid_i,
    // Codec sector results
    input  idn_sec_res_t   sec_res_i,
    input  logic           sec_res_valid_i,
    output logic           sec_res_ready_o,
    // Scheduler events
    input  idn_op_ev_t     ev_i,
    input  logic           ev_valid_i,
    output logic           ev_ready_o,
    // DMA events
    input  idn_dma_ev_t    dma_ev_i,
    input  logic           dma_ev_valid_i,
    output logic           dma_ev_ready_o,
    // Deliveries to the DMA
    output idn_deliver_t   deliver_o,
    output logic           deliver_valid_o,
    input  logic           deliver_ready_i,
    // Slot frees to the buffer manager
    output idn_free_req_t  free_o,
    output logic           free_valid_o,
    input  logic           free_ready_i,
    // Retry requests to the scheduler
    output idn_retry_req_t retry_o,
    output logic           retry_valid_o,
    input  logic           retry_ready_i,
    // Completions to the front end
    output idn_cpl_req_t   cpl_req_o,
    output logic           cpl_req_valid_o,
    input  logic           cpl_req_ready_i,
    // Error log events
    output idn_err_ev_t    err_ev_o,
    output logic           err_ev_valid_o,
    // Control
    input  idn_ctl_t       ctl_i,
    input  logic           abort_valid_i,
    input  idn_tag_t       abort_tag_i
);

  localparam int unsigned TW = $clog2(CFG.NUM_TAGS);
  localparam int unsigned OQ = 4;  // output FIFO depth
  localparam int unsigned OQ_W = $clog2(OQ + 1);
  localparam int unsigned CNT_W = IDN_SECT_W + 1;
  localparam int unsigned SPP = idn_spp(CFG);  // sectors per page and plane

  initial begin
    if (!idn_cfg_ok(CFG)) begin
      $fatal(1, "idn_rec: illegal configuration");
    end
  end

  typedef struct packed {
    logic                   valid;
    idn_nop_e               kind;
    logic                   raw;
    idn_t_t                 t;
    logic [IDN_DIE_W-1:0]   die;
    idn_smask_t             pend;      // sectors of the current attempt not yet resolved
    idn_smask_t             fail;      // failed in the current attempt
    idn_smask_t             erased;
    logic [CNT_W:0]         nsent;     // deliveries sent
    logic [CNT_W:0]         nack;      // deliveries acknowledged
    logic [IDN_CTOT_W-1:0]  ctot;
    logic [IDN_CBITS_W-1:0] cmax;
    logic [IDN_RETRY_W-1:0] retries;
    idn_retry_pol_t         pol;
    logic                   data_out;  // data of the current attempt is out of the die
    logic                   in_rt;     // retry sequence started (a done request is owed)
    logic                   rt_def;    // done request sent: the default level restore runs
    logic                   axi_err;
    logic                   drained;
    logic                   cut;       // CUT seen (a program whose fetch failed)
    logic                   aborted;
    logic                   fin;       // outcome decided, waiting for acknowledgements
    idn_status_e            status;
    idn_smask_t             result;
  } st_t;

  typedef enum logic [2:0] {
    OP_NONE  = 3'd0,
    OP_CMD   = 3'd1,
    OP_ABORT = 3'd2,
    OP_EV    = 3'd3,
    OP_DMA   = 3'd4,
    OP_SEC   = 3'd5
  } op_e;

  // ---------------------------------------------------------------------------------------
  // Input queues for the pulse inputs
  // ---------------------------------------------------------------------------------------
  idn_cmd_t cq_data;
  logic cq_valid, cq_pop, cq_ready;
  idn_tag_t aq_data;
  logic aq_valid, aq_pop, aq_ready;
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

  idn_fifo #(
      .T    (idn_tag_t),
      .DEPTH(2)
  ) u_abort_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (abort_valid_i),
      .in_ready_o (aq_ready),
      .in_data_i  (abort_tag_i),
      .out_valid_o(aq_valid),
      .out_ready_i(aq_pop),
      .out_data_o (aq_data),
      .count_o    (aq_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 0: input choice and state read
  // ---------------------------------------------------------------------------------------
  logic [OQ_W-1:0] dq_cnt, fq_cnt, rq_cnt, pq_cnt;
  logic room, ev_half_q, ev_two, ev_skip;
  op_e      s0_op;
  idn_tag_t s0_tag;

  // Every output FIFO has room for the word in stage 1 and this one.
  assign room    = (32'(dq_cnt) + 2 <= OQ) && (32'(fq_cnt) + 2 <= OQ) &&
                   (32'(rq_cnt) + 2 <= OQ) && (32'(pq_cnt) + 2 <= OQ);
  assign ev_two = ev_i.tag[0] != ev_i.tag[1];
  // Events that change no command: consumed without a state access.
  assign ev_skip = (ev_i.ev == IDN_EV_RESET_DONE) || (ev_i.ev == IDN_EV_SUSPENDED) ||
                   (ev_i.ev == IDN_EV_RESUMED) || (ev_i.kind == IDN_NOP_SUSPEND) ||
                   (ev_i.kind == IDN_NOP_RESUME);

  always_comb begin
    s0_op  = OP_NONE;
    s0_tag = cq_data.tag;
    if (cq_valid) begin
      s0_op  = OP_CMD;
      s0_tag = cq_data.tag;
    end else if (!room) begin
      s0_op = OP_NONE;
    end else if (aq_valid) begin
      s0_op  = OP_ABORT;
      s0_tag = aq_data;
    end else if (ev_valid_i && !ev_skip) begin
      s0_op  = OP_EV;
      s0_tag = ev_half_q ? ev_i.tag[1] : ev_i.tag[0];
    end else if (dma_ev_valid_i) begin
      s0_op  = OP_DMA;
      s0_tag = dma_ev_i.tag;
    end else if (sec_res_valid_i) begin
      s0_op  = OP_SEC;
      s0_tag = sec_res_i.tag;
    end
  end

  assign cq_pop = s0_op == OP_CMD;
  assign aq_pop = s0_op == OP_ABORT;
  assign ev_ready_o      = (ev_valid_i && ev_skip && !cq_valid) ||
                           ((s0_op == OP_EV) && (ev_half_q || !ev_two));
  assign dma_ev_ready_o = s0_op == OP_DMA;
  assign sec_res_ready_o = s0_op == OP_SEC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_half_q <= 1'b0;
    end else if (s0_op == OP_EV) begin
      ev_half_q <= ev_two && !ev_half_q;
    end
  end

  // Stage 1 registers.
  op_e          s1_op_q;
  idn_tag_t     s1_tag_q;
  idn_cmd_t     s1_cmd_q;
  idn_op_ev_t   s1_ev_q;
  logic         s1_half_q;
  idn_dma_ev_t  s1_dma_q;
  idn_sec_res_t s1_sec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_op_q <= OP_NONE;
    end else begin
      s1_op_q <= s0_op;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_op != OP_NONE) begin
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
  st_t rd_word, wr_word, wr_word_q, cur;
  logic wr_en, wr_v_q;
  idn_tag_t wr_tag_q;

  idn_ram_tp #(
      .WIDTH($bits(st_t)),
      .DEPTH(CFG.NUM_TAGS)
  ) u_state (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(TW'(s1_tag_q)),
      .wr_data_i(wr_word),
      .rd_en_i  (s0_op != OP_NONE),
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

  assign cur = (wr_v_q && (wr_tag_q == s1_tag_q)) ? wr_word_q : rd_word;

  // ---------------------------------------------------------------------------------------
  // Stage 1: update
  // ---------------------------------------------------------------------------------------
  idn_deliver_t  dlv;
  idn_free_req_t fre;
  idn_retry_req_t rtr, rtr_done;
  idn_cpl_req_t cpl;
  logic dlv_push, fre_push, rtr_push, cpl_push, err_push;
  st_t nx;
  logic is_read, good, plane_fail, attempt_done, can_retry, dlv_done;
  logic [         1:0] my_planes;
  logic [IDN_CTOT_W:0] ctot_sum;

  assign is_read = (cur.kind == IDN_NOP_READ);

  // Sector results carry the dense sector index (p * SPP + i); the masks of the command, the
  // completion and the retry request use bit 16p + i.
  function automatic idn_smask_t sect_bit(idn_sect_t s);
    return idn_smask_t'(1) << idn_sect_to_bit(SPP, s);
  endfunction

  // Channel events of a command: its own operation, or, for a read in a retry sequence, the
  // set features of the sequence (its timeout ends the command; the restore's end is waited
  // for). Any other event carrying the tag is stale and changes nothing.
  logic ev_own, ev_setf, ev_restore;
  idn_smask_t sec_bit;
  assign sec_bit    = sect_bit(s1_sec_q.sect);
  assign ev_own     = s1_ev_q.kind == cur.kind;
  assign ev_setf    = is_read && (s1_ev_q.kind == IDN_NOP_SET_FEAT) && cur.in_rt;
  assign ev_restore = is_read && (s1_ev_q.kind == IDN_NOP_SET_FEAT) && cur.rt_def;

  always_comb begin
    nx = cur;
    dlv = '0;
    fre = '0;
    rtr = '0;
    cpl = '0;
    dlv_push = 1'b0;
    fre_push = 1'b0;
    rtr_push = 1'b0;
    cpl_push = 1'b0;
    err_push = 1'b0;
    dlv_done = 1'b0;
    good     = (s1_sec_q.res == IDN_SR_CLEAN) || (s1_sec_q.res == IDN_SR_CORRECTED) ||
               (s1_sec_q.res == IDN_SR_ERASED);
    ctot_sum = (IDN_CTOT_W + 1)'(cur.ctot) + (IDN_CTOT_W + 1)'(s1_sec_q.cbits);
    // Planes of this tag in a merged event: tag[p] owns plane p.
    my_planes = !(s1_ev_q.tag[0] != s1_ev_q.tag[1]) ? 2'b11 : (s1_half_q ? 2'b10 : 2'b01);
    plane_fail = (s1_ev_q.fail_planes & my_planes) != 2'b00;
    case (s1_op_q)
      OP_CMD: begin
        nx        = '0;
        nx.valid  = 1'b1;
        nx.kind   = s1_cmd_q.kind;
        nx.raw    = s1_cmd_q.raw;
        nx.t      = s1_cmd_q.t;
        nx.die    = s1_cmd_q.die;
        nx.pol    = s1_cmd_q.retry;
        nx.pend   = (s1_cmd_q.kind == IDN_NOP_READ) ? s1_cmd_q.sect_mask : '0;
        nx.status = IDN_ST_OK;
      end
      OP_ABORT: begin
        nx.aborted = cur.valid;
      end
      OP_SEC: begin
        fre.slot = s1_sec_q.slot;
        if (cur.valid && is_read && ((cur.pend & sec_bit) != '0)) begin
          nx.pend = cur.pend & ~sec_bit;
          if (good && !cur.axi_err && !cur.aborted && !cur.fin) begin
            dlv_push   = 1'b1;
            dlv.slot   = s1_sec_q.slot;
            dlv.tag    = s1_tag_q;
            dlv.sect   = s1_sec_q.sect;
            dlv.erased = s1_sec_q.res == IDN_SR_ERASED;
            dlv.raw    = cur.raw;
            dlv.t      = cur.t;
            nx.nsent   = cur.nsent + 1'b1;
            nx.ctot    = ctot_sum[IDN_CTOT_W] ? '1 : ctot_sum[IDN_CTOT_W-1:0];
            nx.cmax    = (s1_sec_q.cbits > cur.cmax) ? s1_sec_q.cbits : cur.cmax;
            nx.erased  = cur.erased | ((s1_sec_q.res == IDN_SR_ERASED) ? sec_bit : '0);
          end else begin
            fre_push = 1'b1;
            nx.fail  = cur.fail | (good ? '0 : sec_bit);
          end
        end else begin
          // Not expected (command gone, stopped, or a repeated sector): release the slot.
          fre_push = 1'b1;
        end
      end
      OP_DMA: begin
        case (s1_dma_q.ev)
          IDN_DEV_DELIVERED: nx.nack = cur.nack + 1'b1;
          IDN_DEV_AXI_ERR: begin
            nx.axi_err = cur.valid;
            nx.status  = IDN_ST_AXI_ERR;
          end
          IDN_DEV_DRAINED: nx.drained = cur.valid;
          default: ;
        endcase
      end
      OP_EV: begin
        case (s1_ev_q.ev)
          IDN_EV_DATA_DONE: begin
            if (is_read && ev_own) nx.data_out = 1'b1;
          end
          IDN_EV_OP_DONE: begin
            if (is_read) begin
              if (ev_own) nx.data_out = 1'b1;
              if (ev_restore) nx.rt_def = 1'b0;
            end else if (ev_own && !cur.fin && !cur.axi_err) begin
              nx.fin = 1'b1;
              if (sch_kind_pe(cur.kind) && plane_fail) begin
                nx.status = (cur.kind == IDN_NOP_PROGRAM) ? IDN_ST_PROG_FAIL : IDN_ST_ERASE_FAIL;
                nx.result = IDN_SMASK_W'(s1_ev_q.fail_planes & my_planes);
              end else if (!sch_kind_pe(cur.kind)) begin
                nx.result = IDN_SMASK_W'(s1_ev_q.result);
              end
            end
          end
          IDN_EV_TIMEOUT: begin
            if (ev_restore) begin
              // The restore timed out: the channel reset restores the default level.
              nx.rt_def = 1'b0;
              err_push  = cur.valid;
            end else if ((ev_own || ev_setf) && !cur.fin) begin
              nx.fin    = 1'b1;
              nx.status = IDN_ST_TIMEOUT;
              nx.in_rt  = 1'b0;
              err_push  = cur.valid;
            end
          end
          IDN_EV_CUT: begin
            // A program whose fetch failed is cut by the scheduler after the DMA freed its
            // slots; the DMA's AXI_ERR and DRAINED events may come before or after the CUT.
            // An AXI error keeps its status and completes once both have arrived.
            nx.cut = 1'b1;
            if (!cur.axi_err) begin
              nx.fin    = 1'b1;
              nx.status = cur.aborted ? IDN_ST_ABORTED : IDN_ST_RESET_ABORT;
            end
          end
          default: ;
        endcase
      end
      default: ;
    endcase
    // Read attempt outcome.
    attempt_done = nx.valid && is_read && !nx.fin && nx.data_out && (nx.pend == '0);
    can_retry = (nx.fail != '0) && nx.pol.en && (nx.retries < nx.pol.attempts) &&
                ctl_i.opt[IDN_OPT_RETRY_FADDR].en && !nx.axi_err && !nx.aborted;
    rtr_done = '0;
    rtr_done.tag = s1_tag_q;
    rtr_done.done = 1'b1;
    if ((s1_op_q != OP_NONE) && (s1_op_q != OP_CMD)) begin
      if (nx.valid && is_read && !nx.fin && nx.aborted && nx.data_out) begin
        // Aborted reads stop at the next safe point; the codec drops their sectors.
        nx.fin    = 1'b1;
        nx.status = IDN_ST_ABORTED;
      end else if (attempt_done && can_retry) begin
        rtr_push      = 1'b1;
        rtr.tag       = s1_tag_q;
        rtr.sect_mask = nx.fail;
        rtr.retry_idx = nx.pol.first + nx.retries;
        nx.retries    = nx.retries + 1'b1;
        nx.pend       = nx.fail;
        nx.fail       = '0;
        nx.data_out   = 1'b0;
        nx.in_rt      = 1'b1;
      end else if (attempt_done && (!nx.axi_err || nx.drained)) begin
        nx.fin = 1'b1;
        if (!nx.axi_err) begin
          nx.status = (nx.fail != '0) ? IDN_ST_UNCORR : IDN_ST_OK;
          nx.result = nx.fail;
        end
      end
      // A program stopped by an AXI error completes once nothing is in flight (DRAINED) and
      // the scheduler has dropped it (CUT).
      if (nx.valid && !is_read && nx.axi_err && nx.drained && nx.cut) begin
        nx.fin = 1'b1;
      end
      // The default read level is restored once the sequence ends, whatever the outcome; the
      // completion waits for the restore (the scheduler issues it while the retry feature
      // address is enabled), so the tag is not reused while an operation of it is on a die.
      if (nx.fin && nx.in_rt && !rtr_push) begin
        rtr_push  = 1'b1;
        rtr       = rtr_done;
        nx.in_rt  = 1'b0;
        nx.rt_def = ctl_i.opt[IDN_OPT_RETRY_FADDR].en;
      end
      // Deliveries are resolved when each was acknowledged, or, once the command was stopped
      // by an abort or an AXI error, when the DMA reported that nothing of it is in flight
      // (a stopped delivery reports no DELIVERED). An AXI error always waits for DRAINED.
      dlv_done = (nx.nsent == nx.nack) || (nx.drained && (nx.axi_err || nx.aborted));
      if (nx.valid && nx.fin && dlv_done && (!nx.axi_err || nx.drained) && !nx.in_rt &&
          !nx.rt_def) begin
        cpl_push        = 1'b1;
        cpl.tag         = s1_tag_q;
        cpl.status      = nx.status;
        cpl.result      = nx.result;
        cpl.erased_mask = nx.erased;
        cpl.tot_cbits   = nx.ctot;
        cpl.max_cbits   = nx.cmax;
        cpl.retries     = 8'(nx.retries);
        nx.valid        = 1'b0;
      end
    end
  end

  function automatic logic sch_kind_pe(idn_nop_e k);
    return (k == IDN_NOP_PROGRAM) || (k == IDN_NOP_ERASE);
  endfunction

  assign wr_en   = s1_op_q != OP_NONE;
  assign wr_word = nx;

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  logic dq_ready, fq_ready, rq_ready, pq_ready;

  idn_fifo #(
      .T    (idn_deliver_t),
      .DEPTH(OQ)
  ) u_deliver_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dlv_push),
      .in_ready_o (dq_ready),
      .in_data_i  (dlv),
      .out_valid_o(deliver_valid_o),
      .out_ready_i(deliver_ready_i),
      .out_data_o (deliver_o),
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

  idn_fifo #(
      .T    (idn_cpl_req_t),
      .DEPTH(OQ)
  ) u_cpl_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_push),
      .in_ready_o (pq_ready),
      .in_data_i  (cpl),
      .out_valid_o(cpl_req_valid_o),
      .out_ready_i(cpl_req_ready_i),
      .out_data_o (cpl_req_o),
      .count_o    (pq_cnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ev_valid_o <= 1'b0;
    end else begin
      err_ev_valid_o <= err_push && (s1_op_q == OP_EV);
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_push) begin
      err_ev_o      <= '0;
      err_ev_o.code <= IDN_ERR_DIE_TMO;
      err_ev_o.tag  <= s1_tag_q;
      err_ev_o.die  <= cur.die;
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
    !(cpl_push && !pq_ready));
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
  a_retry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_valid_o && !retry_ready_i |=> retry_valid_o && $stable(
      retry_o
  ));
`endif

endmodule
