// idn_xor_ctx: command port and per-context state of the XOR engine.
// Function: keeps per context two counts and the poison flag, and accepts the commands. An
//   accumulate without clear is taken at once (word count + 1; outcome count + 1 with outc).
//   A clear, an accumulate with clear and a read-out wait until both counts of the context
//   are zero and the sweep unit is free; then the clear resets the poison flag (and the
//   accumulate counts itself) and the sweep starts. The word count falls when the last word
//   of an accumulate is written (dec_valid_i) and for each cancel, a cancel held while a
//   stream-1 word of its context is in the engine (held1_i); the outcome count for
//   each done, whose poison (clean low) is applied in the same cycle. Two poison ports
//   (DMA, recovery engine), each always taken. Reset marks every context poisoned: its RAM
//   content is undefined until the first clear.
// Latency: a command is taken in the cycle of cmd_valid_i and cmd_ready_o; its count and
//   flags show in st_o the next cycle; a sweep start is a pulse in the same cycle.
// Handshakes: cmd valid/ready (ready depends on the command: its operation and context);
//   poisons and the decrement have no ready.
module idn_xor_ctx #(
    parameter  idn_pkg::idn_cfg_t CFG     = idn_pkg::IDN_CFG_DATACENTER,
    // Every accumulate is registered with outc and every poison belongs to an accumulate
    // whose outcome is pending (the integration); off for a bench that poisons freely.
    parameter  bit                ORDERED = 1'b1,
    localparam int unsigned       NCTX    = idn_pkg::idn_xor_ctxs(CFG)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Command port
    input  idn_pkg::idn_xor_cmd_t                              cmd_i,
    input  logic                                               cmd_valid_i,
    output logic                                               cmd_ready_o,
    // Poison ports (one per cycle each, always taken): 0 the DMA, 1 the recovery engine
    input  idn_pkg::idn_xor_poison_t                           poison_i,
    input  logic                                               poison_valid_i,
    input  idn_pkg::idn_xor_poison_t                           pout_i,
    input  logic                                               pout_valid_i,
    // Last word of an accumulate written (from the read-modify-write pipeline)
    input  logic                                               dec_valid_i,
    input  logic                     [idn_pkg::IDN_XCTX_W-1:0] dec_ctx_i,
    // A stream-1 word of the context is between the input FIFO and its write (registered)
    input  logic                     [               NCTX-1:0] held1_i,
    // Sweep unit: free for a start, context it works on
    input  logic                                               sweep_idle_i,
    input  logic                                               sweep_busy_i,
    input  logic                     [idn_pkg::IDN_XCTX_W-1:0] sweep_ctx_i,
    output logic                                               start_valid_o,
    output logic                                               start_readout_o,
    output logic                                               start_poisoned_o,
    output logic                     [idn_pkg::IDN_XCTX_W-1:0] start_ctx_o,
    // Status vector
    output idn_pkg::idn_xor_st_t     [               NCTX-1:0] st_o
);

  localparam int unsigned CNT_W = idn_pkg::IDN_XCNT_W;
  localparam logic [CNT_W-1:0] CNT_MAX = CNT_W'(CFG.NUM_TAGS);

  typedef logic [CNT_W-1:0] cnt_t;

  if ((NCTX < 1) || (NCTX > idn_pkg::IDN_XCTX_MAX)) begin : g_check_ctx
    $fatal(1, "idn_xor_ctx: one to four XOR contexts are supported");
  end

  cnt_t [NCTX-1:0] cnt_q;  // accumulates whose last word is not yet written
  cnt_t [NCTX-1:0] ocnt_q;  // accumulates (with outc) whose outcome has not come
  cnt_t [NCTX-1:0] pcan_q;  // cancels held until the context's stream-1 words are written
  cnt_t [NCTX-1:0] ncan;  // held cancels with the ones of this cycle
  cnt_t [NCTX-1:0] rcan;  // cancels applied to the word count in this cycle
  logic [NCTX-1:0] poison_q;
  cnt_t [NCTX-1:0] cnt_d;
  cnt_t [NCTX-1:0] ocnt_d;
  logic [NCTX-1:0] cnt_zero;  // both counts zero, registered from their next values
  logic            is_acc;
  logic            needs_sweep;
  logic            take;
  logic [NCTX-1:0] inc;
  logic [NCTX-1:0] dec_last;
  logic [NCTX-1:0] dec_cancel;
  logic [NCTX-1:0] dec_cancel1;
  logic [NCTX-1:0] inc_out;
  logic [NCTX-1:0] dec_out;
  logic [NCTX-1:0] dec_out1;
  logic [NCTX-1:0] clr;
  logic [NCTX-1:0] psn;
  logic [NCTX-1:0] psn0;
  logic [NCTX-1:0] psn1;
  logic [NCTX-1:0] hit0;
  logic [NCTX-1:0] hit1;
  logic [NCTX-1:0] cmd_sel;

  for (genvar c = 0; c < NCTX; c++) begin : g_zero
    assign cmd_sel[c] = (32'(cmd_i.ctx) == c);
  end

  // A clear, accumulate with clear or read-out of a context waits for both counts to reach
  // zero: every accumulate registered before it has written its last word (or was
  // cancelled) and has its outcome (with its poison), so the sweep sees the complete
  // context and its final flag, and no poison of an earlier accumulate can come after it.
  assign is_acc           = (cmd_i.op == idn_pkg::IDN_XOR_ACC);
  assign needs_sweep      = !is_acc || cmd_i.clear;
  assign cmd_ready_o      = !needs_sweep || (sweep_idle_i && |(cmd_sel & cnt_zero));
  assign take             = cmd_valid_i && cmd_ready_o;

  assign start_valid_o    = take && needs_sweep;
  assign start_readout_o  = (cmd_i.op == idn_pkg::IDN_XOR_READOUT);
  assign start_ctx_o      = cmd_i.ctx;
  assign start_poisoned_o = |(cmd_sel & poison_q);

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    assign inc[c] = take && is_acc && cmd_sel[c];
    assign clr[c] = take && cmd_sel[c] && (cmd_i.clear || (cmd_i.op == idn_pkg::IDN_XOR_CLEAR));
    assign dec_last[c] = dec_valid_i && (32'(dec_ctx_i) == c);
    assign hit0[c] = poison_valid_i && (32'(poison_i.ctx) == c);
    assign hit1[c] = pout_valid_i && (32'(pout_i.ctx) == c);
    assign psn0[c] = hit0[c] && !poison_i.clean;
    assign psn1[c] = hit1[c] && !pout_i.clean;
    assign psn[c] = psn0[c] || psn1[c];
    assign dec_cancel[c] = hit0[c] && poison_i.cancel;
    assign dec_cancel1[c] = hit1[c] && pout_i.cancel;
    assign inc_out[c] = inc[c] && cmd_i.outc;
    assign dec_out[c] = hit0[c] && poison_i.done;
    assign dec_out1[c] = hit1[c] && pout_i.done;

    // A cancel can overtake stream-1 words of its read (the read's words go through the
    // DMA's stream FIFO, its cancel comes on a poison port). The DMA retires a delivery
    // only after its words left that FIFO, so when a cancel comes its read's words are in
    // this engine or written: the cancels of a context wait while it has a stream-1 word in
    // the engine (in the cycle they come when it has none), so the count reaches zero, and
    // a clear is taken, only after the read's last word is written.
    assign ncan[c] = pcan_q[c] + cnt_t'(dec_cancel[c]) + cnt_t'(dec_cancel1[c]);
    assign rcan[c] = held1_i[c] ? '0 : ncan[c];
    assign cnt_d[c] = cnt_q[c] + cnt_t'(inc[c]) - cnt_t'(dec_last[c]) - rcan[c];
    assign ocnt_d[c] = ocnt_q[c] + cnt_t'(inc_out[c]) - cnt_t'(dec_out[c]) - cnt_t'(dec_out1[c]);

    // The zero flag is a register (from the next counts), so the command ready that the
    // front end's accumulate issue depends on sees no count compare.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[c]    <= '0;
        ocnt_q[c]   <= '0;
        pcan_q[c]   <= '0;
        cnt_zero[c] <= 1'b1;
      end else begin
        cnt_q[c]    <= cnt_d[c];
        ocnt_q[c]   <= ocnt_d[c];
        pcan_q[c]   <= ncan[c] - rcan[c];
        cnt_zero[c] <= (cnt_d[c] == '0) && (ocnt_d[c] == '0);
      end
    end

    // A clear resets the flag; a poison in the same cycle (of the new stripe) still sets it.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        poison_q[c] <= 1'b1;
      end else if (clr[c] || psn[c]) begin
        poison_q[c] <= psn[c];
      end
    end

    always_comb begin
      st_o[c]          = '0;
      st_o[c].cnt      = (ocnt_q[c] > cnt_q[c]) ? ocnt_q[c] : cnt_q[c];
      st_o[c].cnt_zero = cnt_zero[c];
      st_o[c].busy     = sweep_busy_i && (32'(sweep_ctx_i) == c);
      if (poison_q[c]) begin
        st_o[c].state = idn_pkg::IDN_XST_POISONED;
      end else if (!cnt_zero[c]) begin
        st_o[c].state = idn_pkg::IDN_XST_ACC;
      end else begin
        st_o[c].state = idn_pkg::IDN_XST_IDLE;
      end
    end
  end

`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("idn_xor_ctx: command dropped or changed while waiting");
  a_cmd_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> (32'(cmd_i.ctx) < NCTX) && (cmd_i.op != 2'd3))
  else $error("idn_xor_ctx: command context or operation out of range");
  a_poison_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!poison_valid_i || (32'(poison_i.ctx) < NCTX)) && (!pout_valid_i || (32'(pout_i.ctx) < NCTX)))
  else $error("idn_xor_ctx: poison context out of range");
  // In the integration every accumulate has an outcome (the recovery engine's completion).
  a_outc_acc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ORDERED && cmd_valid_i && (cmd_i.op == idn_pkg::IDN_XOR_ACC) |-> cmd_i.outc)
  else $error("idn_xor_ctx: accumulate registered without its outcome");
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_o |-> sweep_idle_i)
  else $error("idn_xor_ctx: sweep started while the sweep unit is busy");
  for (genvar c = 0; c < NCTX; c++) begin : g_sva
    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_last[c] || (rcan[c] != '0)) |->
        (32'(cnt_q[c]) + 32'(inc[c]) >= 32'(dec_last[c]) + 32'(rcan[c])))
    else
      $error("idn_xor_ctx: context %0d count below zero (word or cancel without an accumulate)", c);
    // Held cancels are part of the word count (their accumulates are still counted).
    a_held_in_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pcan_q[c] <= cnt_q[c])
    else $error("idn_xor_ctx: context %0d holds more cancels than accumulates", c);
    // The ordering of a read's end behind its words: no clear, read-out or accumulate with
    // clear of a context is taken while a stream-1 word of it is still in the engine.
    a_no_sweep_held1 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && needs_sweep && cmd_sel[c] |-> !held1_i[c])
    else $error("idn_xor_ctx: context %0d cleared or read with a stream-1 word in flight", c);
    a_zero_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnt_zero[c] == ((cnt_q[c] == '0) && (ocnt_q[c] == '0)))
    else $error("idn_xor_ctx: context %0d zero flag differs from its counts", c);
    a_no_out_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_out[c] || dec_out1[c]) |->
        (32'(ocnt_q[c]) + 32'(inc_out[c]) >= 32'(dec_out[c]) + 32'(dec_out1[c])))
    else $error("idn_xor_ctx: context %0d outcome without a registered accumulate", c);
    a_no_out_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inc_out[c] |-> (ocnt_q[c] < CNT_MAX))
    else $error("idn_xor_ctx: context %0d more pending outcomes than tags", c);
    // Ordering: a poison belongs to an accumulate whose outcome is still pending, so it can
    // never land after a later clear of its context (a clear waits for the outcome count at
    // zero) and reaches the context before any waiter of that accumulate reads it.
    a_poison_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ORDERED && (psn[c] || dec_cancel[c] || dec_cancel1[c]) |-> (ocnt_q[c] != '0))
    else $error("idn_xor_ctx: context %0d poison or cancel without a pending outcome", c);
    // No clear (it resets the flag) while a poison of the context comes in its cycle.
    a_no_poison_at_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ORDERED && clr[c] |-> !psn[c])
    else $error("idn_xor_ctx: context %0d poisoned in the cycle of its clear", c);
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inc[c] |-> (cnt_q[c] < CNT_MAX))
    else $error("idn_xor_ctx: context %0d more outstanding accumulates than tags", c);
  end
`endif

endmodule
