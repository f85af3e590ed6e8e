// idn_xor_ctx: command port and per-context state of the XOR engine.
// Function: keeps per context the outstanding accumulate count and the poison flag, and
//   accepts the commands. An accumulate without clear is taken at once (count + 1). A
//   clear, an accumulate with clear and a read-out wait until the context's count is zero
//   and the sweep unit is free; then the clear resets the poison flag (and the accumulate
//   counts itself) and the sweep starts. The count falls by one when the last word of an
//   accumulate is written (dec_valid_i) and for each cancel on the poison port. Reset marks
//   every context poisoned: its RAM content is undefined until the first clear.
// Latency: a command is taken in the cycle of cmd_valid_i and cmd_ready_o; its count and
//   flags show in st_o the next cycle; a sweep start is a pulse in the same cycle.
// Handshakes: cmd valid/ready (ready depends on the command: its operation and context);
//   poison and the decrement have no ready.
module idn_xor_ctx #(
    parameter  idn_pkg::idn_cfg_t CFG  = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       NCTX = idn_pkg::idn_xor_ctxs(CFG)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Command port
    input  idn_pkg::idn_xor_cmd_t                              cmd_i,
    input  logic                                               cmd_valid_i,
    output logic                                               cmd_ready_o,
    // Poison port (one per cycle, always taken)
    input  idn_pkg::idn_xor_poison_t                           poison_i,
    input  logic                                               poison_valid_i,
    // Last word of an accumulate written (from the read-modify-write pipeline)
    input  logic                                               dec_valid_i,
    input  logic                     [idn_pkg::IDN_XCTX_W-1:0] dec_ctx_i,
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

  cnt_t [NCTX-1:0] cnt_q;
  logic [NCTX-1:0] poison_q;
  logic [NCTX-1:0] cnt_zero;
  logic            is_acc;
  logic            needs_sweep;
  logic            take;
  logic [NCTX-1:0] inc;
  logic [NCTX-1:0] dec_last;
  logic [NCTX-1:0] dec_cancel;
  logic [NCTX-1:0] clr;
  logic [NCTX-1:0] psn;
  logic [NCTX-1:0] cmd_sel;

  for (genvar c = 0; c < NCTX; c++) begin : g_zero
    assign cnt_zero[c] = (cnt_q[c] == '0);
    assign cmd_sel[c]  = (32'(cmd_i.ctx) == c);
  end

  // A clear, accumulate with clear or read-out of a context waits for its count to reach
  // zero: every accumulate registered before it has written its last word (or was
  // cancelled), so the sweep sees the complete context.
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
    assign psn[c] = poison_valid_i && (32'(poison_i.ctx) == c);
    assign dec_cancel[c] = psn[c] && poison_i.cancel;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[c] <= '0;
      end else if (inc[c] || dec_last[c] || dec_cancel[c]) begin
        cnt_q[c] <= cnt_q[c] + cnt_t'(inc[c]) - cnt_t'(dec_last[c]) - cnt_t'(dec_cancel[c]);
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
      st_o[c].cnt      = cnt_q[c];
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
    poison_valid_i |-> (32'(poison_i.ctx) < NCTX))
  else $error("idn_xor_ctx: poison context out of range");
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_o |-> sweep_idle_i)
  else $error("idn_xor_ctx: sweep started while the sweep unit is busy");
  for (genvar c = 0; c < NCTX; c++) begin : g_sva
    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_last[c] || dec_cancel[c]) |->
        (32'(cnt_q[c]) + 32'(inc[c]) >= 32'(dec_last[c]) + 32'(dec_cancel[c])))
    else
      $error("idn_xor_ctx: context %0d count below zero (word or cancel without an accumulate)", c);
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inc[c] |-> (cnt_q[c] < CNT_MAX))
    else $error("idn_xor_ctx: context %0d more outstanding accumulates than tags", c);
  end
`endif

endmodule
