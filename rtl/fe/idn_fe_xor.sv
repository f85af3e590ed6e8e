// idn_fe_xor: XOR ordering state of the front-end dispatch: aside slots, context locks and
//   the XOR engine's command port.
// Function: one aside slot per XOR context holds a consumed parity program or XOR read-out
//   (aside_i); it leaves (idle_i, lowest context first) when the context's count is zero
//   (xst_i), a parity program with a credit of its die (rel_prog_o, rel_cmd_o: the
//   dispatch sends it to the scheduler), a read-out into the xro_o request register. An
//   abort of a slot's tag (also in its consumption cycle) makes it leave at once, without
//   the count, into xro_o with abort set (the read-out unit completes it ABORTED); one of a
//   request waiting in xro_o sets its abort. A context is locked (xlock_o) from the
//   consumption of its waiter until a reader's read request (xrd) for it is taken by the
//   engine, or until the waiter's completion (cpl_fire_i) if it ends without reading. The
//   command port carries the dispatch's accumulate (own_v_i: IDN_XOR_ACC with outc,
//   context xi_i, clear xclr_i; xacc_fire_o at its handshake) and the readers' read requests
//   (IDN_XOR_READOUT); a presented command stays presented until taken.
// Latency: a release in the cycle its conditions hold; xro_o registered; xlock_o falls the
//   cycle after the read request's handshake or the waiter's completion request.
// Handshakes: xcmd, xrd and xro valid/ready; aside_i, abort and cpl_fire_i pulses.
module idn_fe_xor #(
    parameter  idn_pkg::idn_cfg_t CFG   = idn_pkg::IDN_CFG_DATACENTER,
    parameter  int unsigned       XCTX  = idn_pkg::idn_xor_ctxs(CFG),
    localparam int unsigned       XN    = (XCTX > 0) ? XCTX : 1,
    localparam int unsigned       XI_W  = (XN > 1) ? $clog2(XN) : 1,
    localparam int unsigned       NDIES = idn_pkg::idn_num_dies(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    // Dispatch
    input logic idle_i,  // S_IDLE: a slot may leave
    input logic own_v_i,  // S_XACC: the accumulate of the checked command is presented
    input logic [XI_W-1:0] xi_i,  // context of the checked command
    input logic xclr_i,
    input logic aside_i,  // the checked waiter goes into its slot
    input logic aside_ro_i,  // it is an XOR read-out
    input idn_pkg::idn_cmd_t aside_cmd_i,
    input logic [NDIES-1:0] has_credit_i,
    // Abort by tag; completion requests taken by the front end (every command's end)
    input logic abort_valid_i,
    input idn_pkg::idn_tag_t abort_tag_i,
    input logic cpl_fire_i,
    input idn_pkg::idn_tag_t cpl_tag_i,
    output logic [XN-1:0] xlock_o,
    output logic rel_go_o,
    output logic rel_prog_o,
    output idn_pkg::idn_cmd_t rel_cmd_o,
    output logic xacc_fire_o,
    // XOR engine command port and context status
    output idn_pkg::idn_xor_cmd_t xcmd_o,
    output logic xcmd_valid_o,
    input logic xcmd_ready_i,
    input idn_pkg::idn_xor_st_t [XN-1:0] xst_i,
    // Context read requests of the readers
    input logic [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_i,
    input logic xrd_valid_i,
    output logic xrd_ready_o,
    // XOR read-outs to the read-out unit
    output idn_pkg::idn_xro_req_t xro_o,
    output logic xro_valid_o,
    input logic xro_ready_i
);

  import idn_pkg::*;

  localparam int unsigned DIE_W = (NDIES > 1) ? $clog2(NDIES) : 1;
  localparam logic [IDN_XCTX_MAX-1:0] XCTX_MASK = IDN_XCTX_MAX'((1 << XCTX) - 1);

  logic     [  XN-1:0] xlock_q;
  idn_tag_t [  XN-1:0] lock_tag_q;  // tag of the waiter that holds the lock
  logic     [  XN-1:0] aside_ab_q;  // the slot's command was aborted
  logic     [  XN-1:0] ab_hit;  // an abort names the slot's command in this cycle
  logic     [  XN-1:0] rel_ab;  // an aborted slot may leave
  logic     [  XN-1:0] cpl_rel;  // the lock's waiter completes without having read
  logic                ab_new;  // an abort names the command going aside
  logic                ab_xro;  // an abort names the waiting read-out request
  logic                rel_abt;  // the command leaving is aborted
  logic     [  XN-1:0] aside_v_q;
  logic     [  XN-1:0] aside_ro_q;
  idn_cmd_t [  XN-1:0] aside_cmd_q;
  logic     [  XN-1:0] rel_ok;
  logic                rel_go;
  logic     [XI_W-1:0] rel_idx;
  logic                rel_ro;
  logic                use_rd;
  logic                rd_lock_q;
  logic                xrd_fire;
  logic     [XI_W-1:0] xrd_i;
  logic     [XI_W-1:0] xi;
  logic                chk_xclr;
  logic                own_v;
  logic                act_aside;
  logic                chk_xro;
  idn_cmd_t            chk_cmd;

  assign xi        = xi_i;
  assign chk_xclr  = xclr_i;
  assign own_v     = own_v_i;
  assign act_aside = aside_i;
  assign chk_xro   = aside_ro_i;
  assign chk_cmd   = aside_cmd_i;
  assign xlock_o   = xlock_q;
  assign rel_go_o  = rel_go;
  assign rel_cmd_o = aside_cmd_q[rel_idx];

  // Aside slots: a waiter leaves its slot when its context's count is zero, a parity
  // program with a credit of its die (to the scheduler, as a program), a read-out when the
  // read-out request register is free. Only in S_IDLE (the dispatch issues nothing from a ring
  // in that cycle, and rel_go gates the ring requests), lowest context first.
  // Aborts: a slot's command is the front end's until it leaves, so an abort that names it
  // (also in its consumption cycle, which accepted it) is applied here: it never goes out in
  // the abort's cycle (the scheduler sees a released command one cycle later and would
  // miss that abort), and from the next cycle on it leaves at once, count or no count, as an
  // aborted request to the read-out unit, which completes it ABORTED. It held no die credit
  // and read nothing, so its context stays as it was. The tag compare runs beside the die
  // credit select of the release, not after it.
  always_comb begin
    for (int unsigned c = 0; c < XN; c++) begin
      ab_hit[c] = abort_valid_i && aside_v_q[c] && (aside_cmd_q[c].tag == abort_tag_i);
      rel_ok[c] = aside_v_q[c] && !aside_ab_q[c] && !ab_hit[c] && xst_i[c].cnt_zero &&
          (aside_ro_q[c] ? !xro_valid_o : has_credit_i[aside_cmd_q[c].die[DIE_W-1:0]]);
      rel_ab[c] = aside_v_q[c] && aside_ab_q[c] && !xro_valid_o;
      cpl_rel[c] = cpl_fire_i && xlock_q[c] && !aside_v_q[c] && (lock_tag_q[c] == cpl_tag_i);
    end
    rel_idx = '0;
    for (int c = XN - 1; c >= 0; c--) begin
      if (rel_ok[c] || rel_ab[c]) rel_idx = XI_W'(c);
    end
  end
  assign rel_go = idle_i && ((rel_ok | rel_ab) != '0);
  assign rel_abt = aside_ab_q[rel_idx];
  assign rel_prog_o = rel_go && !aside_ro_q[rel_idx] && !rel_abt;
  assign rel_ro = rel_go && (aside_ro_q[rel_idx] || rel_abt);
  assign ab_new = abort_valid_i && (chk_cmd.tag == abort_tag_i);
  assign ab_xro = abort_valid_i && xro_valid_o && !xro_ready_i && (xro_o.tag == abort_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlock_q     <= '0;
      aside_v_q   <= '0;
      aside_ab_q  <= '0;
      aside_ro_q  <= '0;
      xro_valid_o <= 1'b0;
      rd_lock_q   <= 1'b0;
    end else begin
      rd_lock_q <= use_rd && xrd_valid_i && !xcmd_ready_i;
      for (int unsigned c = 0; c < XN; c++) begin
        if (ab_hit[c]) aside_ab_q[c] <= 1'b1;
        // A waiter that ends without reading (aborted, or cut while queued) unlocks at its
        // completion request: after it, it sends no read request.
        if (cpl_rel[c]) xlock_q[c] <= 1'b0;
      end
      if (act_aside) begin
        xlock_q[xi]    <= 1'b1;
        aside_v_q[xi]  <= 1'b1;
        aside_ro_q[xi] <= chk_xro;
        aside_ab_q[xi] <= ab_new;
      end
      if (rel_go) begin
        aside_v_q[rel_idx] <= 1'b0;
      end
      if (xrd_fire) begin
        xlock_q[xrd_i] <= 1'b0;
      end
      if (rel_ro) begin
        xro_valid_o <= 1'b1;
      end else if (xro_ready_i) begin
        xro_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_aside) begin
      aside_cmd_q[xi] <= chk_cmd;
      lock_tag_q[xi]  <= chk_cmd.tag;
    end
    if (rel_ro) begin
      xro_o.tag       <= aside_cmd_q[rel_idx].tag;
      xro_o.ctx       <= IDN_XCTX_W'(rel_idx);
      xro_o.sect_mask <= aside_cmd_q[rel_idx].sect_mask;
      xro_o.aborted   <= rel_abt;
    end else if (ab_xro) begin
      // Not taken yet: the read-out unit sees the abort with the request. One taken in the
      // abort's cycle is aborted by the read-out unit itself.
      xro_o.aborted <= 1'b1;
    end
  end

  // Engine command port: the accumulate of S_XACC or a reader's read request. A command
  // presented and not taken stays presented (rd_lock_q for a read request; an accumulate
  // stays in S_XACC), so the port's words are stable while waiting.
  assign use_rd       = rd_lock_q || (!own_v && xrd_valid_i);
  assign xrd_i        = XI_W'(xrd_ctx_i);
  assign xcmd_valid_o = use_rd ? xrd_valid_i : own_v;
  assign xrd_ready_o  = use_rd && xcmd_ready_i;
  assign xacc_fire_o  = own_v && !use_rd && xcmd_ready_i;
  assign xrd_fire     = use_rd && xrd_valid_i && xcmd_ready_i;

  always_comb begin
    xcmd_o = '0;
    if (use_rd) begin
      xcmd_o.op  = IDN_XOR_READOUT;
      xcmd_o.ctx = xrd_ctx_i;
    end else begin
      xcmd_o.op    = IDN_XOR_ACC;
      xcmd_o.ctx   = IDN_XCTX_W'(xi);
      xcmd_o.clear = chk_xclr;
      xcmd_o.outc  = 1'b1;  // the recovery engine sends its outcome at the completion
    end
  end

`ifndef SYNTHESIS
  // A read request only for a context whose waiter has left its slot and not read it; an
  // aside slot written only when free; the engine's port and the read-out request stable
  // while waiting; one release at a time into a free request register.
  a_xrd_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xrd_valid_i |-> XCTX_MASK[xrd_ctx_i] && xlock_q[xrd_i] && !aside_v_q[xrd_i]);
  a_aside_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aside_i |-> !aside_v_q[xi] && !xlock_q[xi] && (XCTX_MASK != '0));
  a_xcmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xcmd_valid_o && !xcmd_ready_i |=> xcmd_valid_o && $stable(
      xcmd_o
  ));
  // The request waiting in xro_o is held; only its abort may rise.
  a_xro_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xro_valid_o && !xro_ready_i |=> xro_valid_o && $stable(
      xro_o.tag
  ) && $stable(
      xro_o.ctx
  ) && $stable(
      xro_o.sect_mask
  ) && ($past(
      xro_o.aborted
  ) -> xro_o.aborted));
  // A lock released by a completion has no read request of its context presented: a
  // waiter's completion comes after its read request was taken, if it sent one.
  for (genvar c = 0; c < XN; c++) begin : g_sva_cpl
    a_cpl_no_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_rel[c] |-> !(xrd_valid_i && (32'(xrd_i) == c)));
    // An aborted slot never goes to the scheduler; a slot named by an abort in this cycle
    // does not leave in it.
    a_ab_no_rel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aside_ab_q[c] || ab_hit[c]) && rel_go && (32'(rel_idx) == c) |->
        !rel_prog_o && aside_ab_q[c]);
  end
  a_rel_ro_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_ro |-> !xro_valid_o);
  a_aside_no_rel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aside_i |-> !rel_go);
`endif

endmodule
