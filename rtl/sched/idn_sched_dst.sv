// idn_sched_dst: die state of one die engine of the die scheduler.
// Function: the registers that describe the die rather than one entry: the active program or
//   erase (its tags, whether it may be suspended, cycles run since issue or resume, suspends
//   so far), the suspend state (none, suspending, suspended, resuming; reads run in this
//   suspend), the cache follower owed after an operation with cache set, the channel reset
//   (from TIMEOUT to RESET_DONE), a candidate being built, the outstanding reservation and
//   the wait counter of the dispatch rule, the count of reads issued while an operation
//   that is no read was ready (at SCH_RD_OVT with one ready, that operation goes next: the
//   turn) and the count of programs issued while an erase, a die-wide operation or a read
//   with slots waited (at SCH_PG_OVT with one waiting: the program turn, no program gets
//   cache and an erase or die-wide operation goes before the programs); both turns are
//   registered. SUSPENDED and RESUMED apply only when their tags match the active
//   operation; a stale one is ignored.
// Latency: every input acts on the state in the next cycle.
// Handshakes: none (pulses of the die engine: cand_take_i, issued_i, cancel_i, res_take_i,
//   res_done_i, ev_valid_i, chan_tmo_i, chan_rst_done_i).
module idn_sched_dst
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Channel events of the die and channel-wide reset events
    input  logic             ev_valid_i,
    input  idn_op_ev_t       ev_i,
    input  logic             chan_tmo_i,
    input  logic             chan_rst_done_i,
    // Dispatch: candidate taken by the builder, accepted by the channel (fields of the
    // candidate taken last)
    input  logic             cand_take_i,
    input  logic             issued_i,
    input  logic             cancel_i,         // ... or dropped by the builder
    input  sch_ck_e          pres_ck_i,
    input  idn_nop_e         pres_kind_i,
    input  logic             pres_cache_i,
    input  idn_tag_t   [1:0] pres_tag_i,
    input  logic             suspv_i,          // an entry is suspended
    input  logic             mw_inc_i,         // the dispatch rule waits this cycle
    input  logic             pe_rdy_i,         // an operation that is no read is ready, fits
    input  logic             pg_ovt_i,         // an erase (or read) waits behind programs
    // Reservations of the die
    input  logic             res_take_i,
    input  logic             res_rt_i,         // the reservation taken is the retry sequence's
    input  logic             res_done_i,
    // State
    output sch_dst_t         dst_o,
    output logic             ev_act_o          // the event's tags are those of the active operation
);

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_sched_dst: illegal configuration");
  end

  sch_dst_t q, d;
  logic ev_act;

  assign ev_act   = q.act_v && (ev_i.tag[0] == q.act_tag[0]) && (ev_i.tag[1] == q.act_tag[1]);
  assign ev_act_o = ev_act;
  assign dst_o    = q;

  // Event fields the die state does not use.
  logic unused_ev;
  assign unused_ev = ^{
      ev_i.ldie, ev_i.plane_mask, ev_i.nstat, ev_i.fail_planes, ev_i.result, ev_i.retry, ev_i.retry_idx
  };

  // ---------------------------------------------------------------------------------------
  // Active operation, suspend, cache follower, channel reset, reservation outstanding
  // ---------------------------------------------------------------------------------------
  always_comb begin
    d = q;
    if (q.act_v && (q.susp == SS_NONE) && !(&q.run)) begin
      d.run = q.run + IDN_SUSP_RUN_W'(1);
    end
    d.mw = mw_inc_i ? q.mw + SCH_MWAIT_W'(1) : q.mw;
    // Events of the active program or erase (a SUSPEND or RESUME that ends carries its tags).
    if (ev_valid_i && ev_act) begin
      case (ev_i.ev)
        IDN_EV_OP_DONE, IDN_EV_TIMEOUT: begin
          if (sch_is_destructive(ev_i.kind)) begin
            d.act_v = 1'b0;
            d.susp  = SS_NONE;
          end
        end
        IDN_EV_SUSPENDED: begin
          if (q.susp == SS_SUSPENDING) begin
            d.susp = SS_SUSPENDED;
            d.srd  = '0;
          end
        end
        IDN_EV_RESUMED: begin
          if (q.susp == SS_RESUMING) begin
            d.susp = SS_NONE;
            d.run  = '0;
          end
        end
        default: ;
      endcase
    end
    if (cand_take_i) begin
      d.pres = 1'b1;
    end
    if (cancel_i) begin
      d.pres = 1'b0;
    end
    if (issued_i) begin
      d.pres = 1'b0;
      d.mw   = '0;
      case (pres_ck_i)
        CK_NORMAL: begin
          if (q.susp == SS_SUSPENDED) begin
            d.srd = q.srd + SCH_SRD_W'(1);
          end
          if (sch_is_destructive(pres_kind_i) && !q.act_v) begin
            d.act_v   = 1'b1;
            d.act_ok  = !pres_cache_i && !q.cache_pend;
            d.act_tag = pres_tag_i;
            d.nsusp   = '0;
            d.run     = '0;
          end else if (sch_is_destructive(pres_kind_i)) begin
            d.act_ok = 1'b0;
          end
          d.cache_pend = pres_cache_i;
          d.cache_rd   = (pres_kind_i == IDN_NOP_READ);
          // Reads overtaking a ready operation that is no read are counted (saturating);
          // the count clears when such an operation is issued.
          if (pres_kind_i != IDN_NOP_READ) begin
            d.ovt = '0;
          end else if (pe_rdy_i && (q.ovt != SCH_OVT_W'(SCH_RD_OVT))) begin
            d.ovt = q.ovt + SCH_OVT_W'(1);
          end
          // Programs issued while an erase, a die-wide operation or a read with slots waits
          // are counted (saturating); an erase or die-wide operation issued clears the
          // count, and so does a program issued while none waits.
          if (pres_kind_i == IDN_NOP_PROGRAM) begin
            if (!pg_ovt_i) begin
              d.pgo = '0;
            end else if (q.pgo != SCH_PGO_W'(SCH_PG_OVT)) begin
              d.pgo = q.pgo + SCH_PGO_W'(1);
            end
          end else if (pres_kind_i != IDN_NOP_READ) begin
            d.pgo = '0;
          end
        end
        CK_SUSPEND: begin
          if (d.act_v) begin
            d.susp  = SS_SUSPENDING;
            d.nsusp = q.nsusp + 4'd1;
          end
        end
        CK_RESUME: begin
          if (suspv_i) begin
            d.susp = SS_RESUMING;
          end
        end
        default: ;
      endcase
    end
    if (chan_tmo_i) begin
      d.in_reset   = 1'b1;
      d.cache_pend = 1'b0;
    end
    if (chan_rst_done_i) begin
      d.in_reset   = 1'b0;
      d.cache_pend = 1'b0;
      d.susp       = SS_NONE;
      d.act_v      = 1'b0;
    end
    // Reservation outstanding.
    if (res_take_i) begin
      d.res_out = 1'b1;
      d.res_rt  = res_rt_i;
    end
    if (res_done_i) begin
      d.res_out = 1'b0;
    end
    // The turn of the ready operation that is no read: registered, so the candidate choice
    // reads one flop for it.
    d.pe_turn = pe_rdy_i && (d.ovt == SCH_OVT_W'(SCH_RD_OVT));
    d.pg_turn = pg_ovt_i && (d.pgo == SCH_PGO_W'(SCH_PG_OVT));
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q <= '0;
    end else begin
      q <= d;
    end
  end

`ifndef SYNTHESIS
  a_issue_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issued_i || cancel_i) |-> q.pres);
  a_issue_or_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issued_i && cancel_i));
  a_res_done_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_done_i |-> q.res_out);
  // The overtaking count saturates at SCH_RD_OVT, and the turn is only taken at it.
  a_ovt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(q.ovt) <= SCH_RD_OVT) && (!q.pe_turn || (32'(q.ovt) == SCH_RD_OVT)));
  a_pgo_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(q.pgo) <= SCH_PG_OVT) && (!q.pg_turn || (32'(q.pgo) == SCH_PG_OVT)));
`endif

endmodule
