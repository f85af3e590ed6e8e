// idn_fe_disp: descriptor dispatch: ring selection, validation, die credits, tag allocation.
// Function: picks by weighted round robin (SQ_WEIGHT descriptors per turn) a ring with a
//   landed descriptor, a free invalid-completion slot and no unresolved wait, reads and
//   validates (idn_fe_check) its head descriptor and acts: busy tag -> TAG_BUSY event;
//   invalid -> INVALID completion (a tag in range stays busy until its write response);
//   valid without a die credit, with its bucket (idn_fe_bkt) below zero or held by an XOR
//   rule -> the ring waits (head kept, other rings go on); valid -> cmd_o, one credit, its
//   bucket charged, the tag table entry written. A tag whose completion write is in flight
//   makes its ring wait for it. XOR (idn_fe_xor): an accumulate issues in the cycle the
//   engine takes its IDN_XOR_ACC (one with clear only at its context's count zero); a
//   parity program or read-out goes into its context's aside slot and leaves it at count
//   zero (to cmd_o, or to xro_o; an aborted one at once to xro_o, marked aborted); from
//   then until its context is read (xrd) or it completes the context's accumulates and
//   second waiters wait. Copyback: both die credits in one cycle, and the
//   credit hold (idn_fe_cred) for one waiting copyback; no command in the cycle after it.
// Latency: one descriptor per BPD + 4 cycles (5 at 512 bits), an accumulate one more cycle
//   at least (the engine's handshake); cmd_o is registered.
// Handshakes: cmd_o and tag writes are pulses; the error event is valid/ready; the
//   invalid completion push is a pulse into a slot known to be free; xcmd, xrd and xro
//   valid/ready.
module idn_fe_disp #(
    parameter  idn_pkg::idn_cfg_t CFG    = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       NSQ    = CFG.NUM_SQ,
    localparam int unsigned       RW     = idn_pkg::IDN_RIDX_W,
    localparam int unsigned       BPD    = 512 / CFG.AXI_DW,
    localparam int unsigned       WORD_W = (BPD > 1) ? $clog2(BPD) : 1,
    localparam int unsigned       NDIES  = idn_pkg::idn_num_dies(CFG),
    parameter  int unsigned       XCTX   = idn_pkg::idn_xor_ctxs(CFG),
    parameter  bit                XPRG   = 1'b1,
    parameter  bit                XRO    = 1'b1,
    localparam int unsigned       XN     = (XCTX > 0) ? XCTX : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_pkg::idn_ring_regs_t [NSQ-1:0] ring_regs_i,
    input logic [3:0] page_bits_i,
    // Prefetch buffer
    input logic [NSQ-1:0] dsc_avail_i,
    input logic [NSQ-1:0][RW-1:0] dsc_idx_i,
    output logic dsc_rd_en_o,
    output logic [1:0] dsc_rd_ring_o,
    output logic [WORD_W-1:0] dsc_rd_word_o,
    input logic [CFG.AXI_DW-1:0] dsc_rd_data_i,
    output logic dsc_pop_o,
    output logic [1:0] dsc_pop_ring_o,
    // Commands to the die scheduler, credits back
    output idn_pkg::idn_cmd_t cmd_o,
    output logic cmd_valid_o,
    input logic [NDIES-1:0] cmd_credit_i,
    // Tag table
    input logic [CFG.NUM_TAGS-1:0] tag_busy_i,
    input logic [CFG.NUM_TAGS-1:0] tag_cplw_i,  // completion write in flight
    output logic tag_set_o,
    output logic tag_set_cmd_o,  // entry with meta and list
    output idn_pkg::idn_tag_t tag_set_tag_o,
    output logic [1:0] tag_set_ring_o,
    output logic [1:0] tag_set_cls_o,
    output logic tag_set_irq_o,
    output idn_pkg::idn_sgl_t tag_set_sgl_o,
    // Invalid completions (one slot per ring in the completion writer)
    input logic [NSQ-1:0] inv_free_i,
    output logic inv_push_o,
    output logic [1:0] inv_ring_o,
    output idn_pkg::idn_tag_t inv_tag_o,
    output logic inv_tag_ok_o,  // tag in range, marked busy
    output logic [1:0] inv_cls_o,
    output logic inv_irq_o,
    // TAG_BUSY error event
    output logic err_valid_o,
    input logic err_ready_i,
    output idn_pkg::idn_tag_t err_tag_o,
    output logic [1:0] err_ring_o,
    output logic [RW-1:0] err_ridx_o,
    // XOR engine command port and context status
    output idn_pkg::idn_xor_cmd_t xcmd_o,
    output logic xcmd_valid_o,
    input logic xcmd_ready_i,
    input idn_pkg::idn_xor_st_t [XN-1:0] xst_i,
    // Context read requests of the readers (XOR read-out, parity program fill)
    input logic [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_i,
    input logic xrd_valid_i,
    output logic xrd_ready_o,
    // XOR read-outs whose context count is zero, to the read-out unit
    output idn_pkg::idn_xro_req_t xro_o,
    output logic xro_valid_o,
    input logic xro_ready_i,
    // Abort by tag and completion requests taken (the aside slots and context locks)
    input logic abort_valid_i,
    input idn_pkg::idn_tag_t abort_tag_i,
    input logic cpl_fire_i,
    input idn_pkg::idn_tag_t cpl_tag_i
);

  import idn_pkg::*;

  localparam int unsigned DIE_W = (NDIES > 1) ? $clog2(NDIES) : 1;
  localparam int unsigned WCNT_W = $clog2(BPD + 1);
  localparam int unsigned TW = $clog2(CFG.NUM_TAGS);

  localparam int unsigned XI_W = (XN > 1) ? $clog2(XN) : 1;

  typedef enum logic [2:0] {
    S_IDLE,   // select a ring, or release an aside command
    S_READ,   // read the descriptor words
    S_CHECK,  // validation stages
    S_ACT,    // act on the result
    S_ERR,    // wait for the error event to be taken
    S_XACC    // an accumulate: wait for the XOR engine to register it, then issue
  } state_e;

  state_e state_q;
  logic [1:0] ring_q;
  logic [WCNT_W-1:0] rd_cnt_q;  // words read
  logic rd_dv_q;  // RAM data valid this cycle
  logic [WORD_W-1:0] rd_dw_q;  // word index of that data
  logic [511:0] desc_q;
  logic chk_start_q;
  logic [NSQ-1:0] blk_q;  // ring waits for a credit of blk_die_q
  logic [NSQ-1:0][DIE_W-1:0] blk_die_q;
  logic [NSQ-1:0] tblk_q;  // ring waits for tag tblk_tag_q to be freed
  logic [NSQ-1:0][TW-1:0] tblk_tag_q;
  logic [NSQ-1:0] blk_cb_q;  // the waiting descriptor is a copyback (also blk_dst_q)
  logic [NSQ-1:0][DIE_W-1:0] blk_dst_q;
  logic [NSQ-1:0] blk_same_q;  // a copyback of one die
  logic [NSQ-1:0] wake;  // a ring waiting for a credit has the credits it needs
  logic [NDIES-1:0] rel_ok;  // an aside parity program of the die may take a credit
  logic cred_ok;  // the checked command may take its credits (registered)
  logic [NSQ-1:0] bblk_q;  // ring waits for its bucket bblk_wr_q (0 read, 1 program)
  logic [NSQ-1:0] bblk_wr_q;
  logic [NSQ-1:0] rd_elig;  // registered eligible flags of the buckets
  logic [NSQ-1:0] wr_elig;
  logic chg_wr_q;  // the checked descriptor charges the program bucket
  logic [IDN_BKT_CHG_W-1:0] chg_amt_q;  // and this many bytes
  logic bkt_ok;

  // Check results
  logic chk_valid;
  logic chk_invalid;
  idn_cmd_t chk_cmd;
  logic [1:0] chk_cls;
  logic chk_irq;
  idn_sgl_t chk_sgl;
  logic chk_xacc;
  logic chk_xwait;
  logic chk_xro;
  logic chk_cb;
  logic chk_cb_same;
  logic tag_in_range;
  logic tag_busy;
  logic tag_closing;  // busy, its completion write in flight
  logic die_credit;

  // ---------------------------------------------------------------------------------------
  // Ring selection
  // ---------------------------------------------------------------------------------------
  logic [NSQ-1:0] sel_req;
  logic [NSQ-1:0] gnt;
  logic [1:0] gnt_idx;
  logic [NSQ-1:0][7:0] weight;
  logic select;
  logic [NSQ-1:0] arb_req;
  logic arb_ack;
  logic arb_cancel;
  logic act;  // the descriptor is acted on in this cycle
  logic act_busy;
  logic act_tag_wait;
  logic act_invalid;
  logic act_wait;
  logic act_bwait;  // valid, its bucket below zero
  logic act_issue;
  logic act_xhold;  // valid, an XOR ordering rule holds it
  logic act_aside;  // valid parity program or read-out into its aside slot
  logic act_go;  // valid, dispatched (an accumulate after the engine's handshake)
  logic act_xacc;

  // XOR state
  logic [XI_W-1:0] xi;  // context of the checked command
  logic chk_xclr;
  logic x_held;
  logic [XN-1:0] xlock_q;  // a waiter of the context consumed, context not yet read
  logic rel_go;  // an aside command leaves its slot in this cycle
  logic rel_prog;  // it is a parity program (to cmd_o)
  idn_cmd_t rel_cmd;
  logic [NSQ-1:0] xblk_q;  // ring waits for an XOR rule of context xblk_ctx_q
  logic [NSQ-1:0][XI_W-1:0] xblk_ctx_q;
  logic [NSQ-1:0] xblk_clr_q;  // and, for an accumulate with clear, its count zero
  logic xacc_fire;

  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      sel_req[r] = (state_q == S_IDLE) && dsc_avail_i[r] && inv_free_i[r] &&
          (!blk_q[r] || wake[r]) && (!tblk_q[r] || !tag_busy_i[tblk_tag_q[r]]) &&
          (!bblk_q[r] || (bblk_wr_q[r] ? wr_elig[r] : rd_elig[r])) &&
          (!xblk_q[r] || (!xlock_q[xblk_ctx_q[r]] &&
                          (!xblk_clr_q[r] || xst_i[xblk_ctx_q[r]].cnt_zero))) && !rel_go;
      weight[r] = ring_regs_i[r].sq_weight;
    end
  end

  // A ring's weight counts descriptors consumed (issued, completed as invalid or reported as
  // a busy tag), not selections: the grant is locked from the selection through the read
  // and check of the head descriptor, ended with an acknowledge when the descriptor is
  // consumed, and cancelled without a count when it waits for a die credit or a tag. The
  // ring's own request stands for it while locked.
  assign arb_req = (state_q == S_IDLE) ? sel_req : NSQ'(1) << ring_q;
  assign select = (state_q == S_IDLE) && (gnt != '0);
  assign arb_ack = select || act_invalid || act_issue || act_aside ||
      ((state_q == S_ERR) && err_ready_i);
  assign arb_cancel = act_wait || act_tag_wait || act_bwait || act_xhold;

  idn_wrr_arb #(
      .N       (NSQ),
      .WEIGHT_W(8)
  ) u_wrr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .weight_i (weight),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (arb_ack),
      .lock_i   (select),
      .cancel_i (arb_cancel)
  );

  // ---------------------------------------------------------------------------------------
  // Descriptor read: BPD words, data one cycle after each read
  // ---------------------------------------------------------------------------------------
  assign dsc_rd_en_o   = (state_q == S_READ) && (rd_cnt_q != WCNT_W'(BPD));
  assign dsc_rd_ring_o = ring_q;
  assign dsc_rd_word_o = WORD_W'(rd_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_dv_q <= 1'b0;
      rd_dw_q <= '0;
    end else begin
      rd_dv_q <= dsc_rd_en_o;
      rd_dw_q <= dsc_rd_word_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_dv_q) begin
      desc_q[32'(rd_dw_q)*CFG.AXI_DW+:CFG.AXI_DW] <= dsc_rd_data_i;
    end
  end

  idn_fe_check #(
      .CFG (CFG),
      .XCTX(XCTX),
      .XPRG(XPRG),
      .XRO (XRO)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (chk_start_q),
      .desc_i     (idn_desc_t'(desc_q)),
      .page_bits_i(page_bits_i),
      .valid_o    (chk_valid),
      .invalid_o  (chk_invalid),
      .cmd_o      (chk_cmd),
      .cls_o      (chk_cls),
      .irq_o      (chk_irq),
      .sgl_o      (chk_sgl),
      .xacc_o     (chk_xacc),
      .xwait_o    (chk_xwait),
      .xro_o      (chk_xro),
      .cb_o       (chk_cb),
      .cb_same_o  (chk_cb_same)
  );

  // ---------------------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------------------

  assign tag_in_range = (32'(chk_cmd.tag) < CFG.NUM_TAGS);
  assign tag_busy = tag_in_range && tag_busy_i[chk_cmd.tag[TW-1:0]];
  assign tag_closing = tag_busy && tag_cplw_i[chk_cmd.tag[TW-1:0]];
  assign die_credit = cred_ok;

  assign act = (state_q == S_ACT) && chk_valid;
  assign act_busy = act && tag_busy && !tag_closing;
  assign act_tag_wait = act && tag_closing;
  assign act_invalid = act && !tag_busy && chk_invalid;
  assign act_bwait = act && !tag_busy && !chk_invalid && !bkt_ok;
  assign act_xhold = act && !tag_busy && !chk_invalid && bkt_ok && x_held;
  assign act_aside = act && !tag_busy && !chk_invalid && bkt_ok && !x_held && chk_xwait;
  assign act_wait     = act && !tag_busy && !chk_invalid && bkt_ok && !x_held && !chk_xwait &&
      !die_credit;
  assign act_go = act && !tag_busy && !chk_invalid && bkt_ok && !x_held && !chk_xwait && die_credit;
  assign act_xacc = act_go && chk_xacc;
  assign act_issue = (act_go && !chk_xacc) || xacc_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= S_IDLE;
      ring_q      <= '0;
      rd_cnt_q    <= '0;
      chk_start_q <= 1'b0;
    end else begin
      chk_start_q <= 1'b0;
      case (state_q)
        S_IDLE: begin
          if (select) begin
            state_q  <= S_READ;
            ring_q   <= gnt_idx;
            rd_cnt_q <= '0;
          end
        end
        S_READ: begin
          if (dsc_rd_en_o) begin
            rd_cnt_q <= rd_cnt_q + WCNT_W'(1);
          end
          // The last word lands in the cycle after its read.
          if (rd_dv_q && (rd_dw_q == WORD_W'(BPD - 1))) begin
            state_q     <= S_CHECK;
            chk_start_q <= 1'b1;
          end
        end
        S_CHECK: begin
          state_q <= S_ACT;
        end
        S_ACT: begin
          if (act_busy) begin
            state_q <= S_ERR;
          end else if (act_xacc) begin
            state_q <= S_XACC;
          end else if (act) begin
            state_q <= S_IDLE;
          end
        end
        S_XACC: begin
          if (xacc_fire) begin
            state_q <= S_IDLE;
          end
        end
        S_ERR: begin
          if (err_ready_i) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // A ring waits on a die credit with its head descriptor left in the buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_q      <= '0;
      blk_die_q  <= '0;
      blk_cb_q   <= '0;
      blk_dst_q  <= '0;
      blk_same_q <= '0;
      tblk_q     <= '0;
      tblk_tag_q <= '0;
      bblk_q     <= '0;
      bblk_wr_q  <= '0;
      xblk_q     <= '0;
      xblk_ctx_q <= '0;
      xblk_clr_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NSQ; r++) begin
        if (act && (ring_q == 2'(r))) begin
          blk_q[r]      <= act_wait;
          blk_die_q[r]  <= chk_cmd.die[DIE_W-1:0];
          blk_cb_q[r]   <= chk_cb;
          blk_dst_q[r]  <= chk_cmd.dst_die[DIE_W-1:0];
          blk_same_q[r] <= chk_cb_same;
          tblk_q[r]     <= act_tag_wait;
          tblk_tag_q[r] <= chk_cmd.tag[TW-1:0];
          bblk_q[r]     <= act_bwait;
          bblk_wr_q[r]  <= chg_wr_q;
          xblk_q[r]     <= act_xhold;
          xblk_ctx_q[r] <= xi;
          xblk_clr_q[r] <= chk_xacc && chk_xclr;
        end
      end
    end
  end

  assign dsc_pop_o = act_invalid || act_issue || act_aside || ((state_q == S_ERR) && err_ready_i);
  assign dsc_pop_ring_o = ring_q;

  // ---------------------------------------------------------------------------------------
  // Bandwidth regulator: charge of the checked descriptor, buckets
  // ---------------------------------------------------------------------------------------
  // Read and raw read charge the read bucket; program, raw program and erase the program
  // bucket; every other command the read bucket. Data commands are charged their selected
  // sectors times the sector size, commands without data NODATA_CHARGE. The command is
  // registered by the check at its start, two cycles before its result: the charge is
  // registered in the first cycle of S_ACT and ready when the result is.
  localparam int unsigned SEC_SH = $clog2(CFG.SECTOR_BYTES);
  localparam int unsigned NSEC_W = $clog2(IDN_SMASK_W + 1);

  if (((1 << SEC_SH) != CFG.SECTOR_BYTES) ||
      (IDN_SMASK_W * CFG.SECTOR_BYTES >= (1 << IDN_BKT_CHG_W))) begin : g_check_charge
    $fatal(1, "idn_fe_disp: sector size not a power of two or a page charge too wide");
  end

  logic [NSEC_W-1:0] chk_nsec;
  logic chk_data;
  logic chk_wr;

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_nsec (
      .in_i (chk_cmd.sect_mask),
      .cnt_o(chk_nsec)
  );

  assign chk_data = ((chk_cls == 2'd0) || (chk_cls == 2'd1)) &&
      ((chk_cmd.kind == IDN_NOP_READ) || (chk_cmd.kind == IDN_NOP_PROGRAM));
  assign chk_wr = (chk_cls == 2'd1) || (chk_cls == 2'd2);

  always_ff @(posedge clk_i) begin
    if (state_q == S_ACT) begin
      chg_wr_q <= chk_wr;
      chg_amt_q <= chk_data ? (IDN_BKT_CHG_W'(chk_nsec) << SEC_SH) :
          ring_regs_i[ring_q].nodata_charge;
    end
  end

  assign bkt_ok = chg_wr_q ? wr_elig[ring_q] : rd_elig[ring_q];

  for (genvar r = 0; r < NSQ; r++) begin : g_bkt
    idn_fe_bkt u_rd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .en_i       (ring_regs_i[r].rd_bkt_en),
        .rate_i     (ring_regs_i[r].rd_rate),
        .burst_i    (ring_regs_i[r].rd_burst),
        .chg_valid_i((act_issue || act_aside) && (ring_q == 2'(r)) && !chg_wr_q),
        .chg_i      (chg_amt_q),
        .elig_o     (rd_elig[r])
    );
    idn_fe_bkt u_wr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .en_i       (ring_regs_i[r].wr_bkt_en),
        .rate_i     (ring_regs_i[r].wr_rate),
        .burst_i    (ring_regs_i[r].wr_burst),
        .chg_valid_i((act_issue || act_aside) && (ring_q == 2'(r)) && chg_wr_q),
        .chg_i      (chg_amt_q),
        .elig_o     (wr_elig[r])
    );
  end

  // ---------------------------------------------------------------------------------------
  // XOR ordering
  // ---------------------------------------------------------------------------------------
  // The checked command's context (in range whenever the command is valid and has XOR
  // control). An accumulate waits while a waiter of its context is consumed and has not
  // read the context (a clear must not overwrite what the waiter is to read), and one
  // with clear also until the count is zero (the engine takes it only then, and the port
  // must not hold other commands). A second waiter of a context waits until the first has
  // read it. Counts are read from the engine's registered status: an accumulate's count
  // rises one cycle after its handshake and is visible a cycle later, while the next
  // action comes BPD + 4 cycles after it.
  assign xi = XI_W'(chk_sgl.xctl.ctx);
  assign chk_xclr = chk_sgl.xctl.clear;
  assign x_held   = (chk_xacc || chk_xwait) &&
      (xlock_q[xi] || (chk_xacc && chk_xclr && !xst_i[xi].cnt_zero));

  idn_fe_xor #(
      .CFG (CFG),
      .XCTX(XCTX)
  ) u_xor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .idle_i       (state_q == S_IDLE),
      .own_v_i      (state_q == S_XACC),
      .xi_i         (xi),
      .xclr_i       (chk_xclr),
      .aside_i      (act_aside),
      .aside_ro_i   (chk_xro),
      .aside_cmd_i  (chk_cmd),
      .has_credit_i (rel_ok),
      .abort_valid_i(abort_valid_i),
      .abort_tag_i  (abort_tag_i),
      .cpl_fire_i   (cpl_fire_i),
      .cpl_tag_i    (cpl_tag_i),
      .xlock_o      (xlock_q),
      .rel_go_o     (rel_go),
      .rel_prog_o   (rel_prog),
      .rel_cmd_o    (rel_cmd),
      .xacc_fire_o  (xacc_fire),
      .xcmd_o       (xcmd_o),
      .xcmd_valid_o (xcmd_valid_o),
      .xcmd_ready_i (xcmd_ready_i),
      .xst_i        (xst_i),
      .xrd_ctx_i    (xrd_ctx_i),
      .xrd_valid_i  (xrd_valid_i),
      .xrd_ready_o  (xrd_ready_o),
      .xro_o        (xro_o),
      .xro_valid_o  (xro_valid_o),
      .xro_ready_i  (xro_ready_i)
  );

  // ---------------------------------------------------------------------------------------
  // Die credits and the copyback credit hold
  // ---------------------------------------------------------------------------------------
  // A disabled ring's copyback neither records the hold nor keeps it.
  logic [NSQ-1:0] ring_en;
  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      ring_en[r] = (ring_regs_i[r].sq_size != '0);
    end
  end

  idn_fe_cred #(
      .CFG(CFG)
  ) u_cred (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ring_en_i   (ring_en),
      .weight_i    (weight),
      .cmd_ring_i  (ring_q),
      .cmd_src_i   (chk_cmd.die[DIE_W-1:0]),
      .cmd_dst_i   (chk_cmd.dst_die[DIE_W-1:0]),
      .cmd_cb_i    (chk_cb),
      .cmd_same_i  (chk_cb_same),
      .sample_i    (state_q == S_ACT),
      .cred_ok_o   (cred_ok),
      .iss_i       (act_issue),
      .rec_i       (act_wait && ring_en[ring_q]),
      .blk_cb_i    (blk_cb_q),
      .blk_same_i  (blk_same_q),
      .blk_src_i   (blk_die_q),
      .blk_dst_i   (blk_dst_q),
      .wake_o      (wake),
      .rel_ok_o    (rel_ok),
      .rel_i       (rel_prog),
      .rel_die_i   (rel_cmd.die[DIE_W-1:0]),
      .pop_i       (dsc_pop_o),
      .pop_ring_i  (dsc_pop_ring_o),
      .cmd_credit_i(cmd_credit_i)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_o <= 1'b0;
    end else begin
      cmd_valid_o <= act_issue || rel_prog;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_issue) begin
      cmd_o <= chk_cmd;
    end else if (rel_prog) begin
      cmd_o <= rel_cmd;
    end
  end

  assign tag_set_o      = act_issue || act_aside || (act_invalid && tag_in_range);
  assign tag_set_cmd_o  = act_issue || act_aside;
  assign tag_set_tag_o  = chk_cmd.tag;
  assign tag_set_ring_o = ring_q;
  assign tag_set_cls_o  = chk_cls;
  assign tag_set_irq_o  = chk_irq;
  assign tag_set_sgl_o  = chk_sgl;

  assign inv_push_o     = act_invalid;
  assign inv_ring_o     = ring_q;
  assign inv_tag_o      = chk_cmd.tag;
  assign inv_tag_ok_o   = tag_in_range;
  assign inv_cls_o      = chk_cls;
  assign inv_irq_o      = chk_irq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_tag_o  <= '0;
      err_ring_o <= '0;
      err_ridx_o <= '0;
    end else if (act_busy) begin
      err_tag_o  <= chk_cmd.tag;
      err_ring_o <= ring_q;
      err_ridx_o <= dsc_idx_i[ring_q];
    end
  end
  assign err_valid_o = (state_q == S_ERR);

`ifndef SYNTHESIS
  a_inv_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_push_o |-> inv_free_i[inv_ring_o]);
  a_pop_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dsc_pop_o |-> dsc_avail_i[ring_q]);
  a_take_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_issue |-> (32'(chk_cmd.die) < NDIES));
  a_set_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_set_o |-> !tag_busy_i[tag_set_tag_o[TW-1:0]]);
  a_err_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_tag_o
  ) && $stable(
      err_ring_o
  ) && $stable(
      err_ridx_o
  ));
  // The charge is registered in the first cycle of S_ACT, before the check result.
  a_charge_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act |-> $past(state_q) == S_ACT);
  a_rel_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_go |-> !act_issue && !select);
  a_select_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  // The scheduler enters a copyback's program entry in the cycle after the copyback.
  a_no_cmd_after_cb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && (cmd_o.kind == IDN_NOP_COPYBACK) |=> !cmd_valid_o);
  a_dst_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && (cmd_o.kind != IDN_NOP_COPYBACK) |->
      (cmd_o.dst_die == '0) && (cmd_o.dst_block == '0) && (cmd_o.dst_page == '0) &&
      (cmd_o.dst_t == '0));
  // Only a checked copyback goes out as one.
  a_cb_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    act && !chk_invalid |-> (chk_cb == (chk_cmd.kind == IDN_NOP_COPYBACK)));
`endif

endmodule
