// idn_sched_retry: read-retry sequence of one die engine of the die scheduler.
// Function: holds the die's current retry request (completed from the command store) and
//   steps through the sequence: wait until the die is quiet, set the read-retry feature to
//   retry_tab[retry_idx] (when the retry feature address is enabled), reserve the failed
//   sectors' slots, re-read them, then hold the die exclusive until the next request; a done
//   request ends the exclusivity after restoring the default read level (retry_default)
//   exactly when its restore is set (even if the address was disabled meanwhile). A
//   channel reset during the sequence sets the level again before the re-read and repeats an
//   operation of the sequence that was cut (one accepted in the timeout cycle itself is not
//   cut; a re-read whose DATA_DONE was seen is complete). Its next operation is a candidate
//   with priority while the sequence is active. A copyback's re-read (rt_i.cb) reserves
//   nothing and runs on the copyback's chain (rt_i.head), never released on a timeout.
//   A one-entry request register takes the next request while an attempt runs; further
//   requests of the die wait in its queue in the retry request port (idn_sched_rtq).
// Latency: a request is taken in its valid cycle when the register is free, and starts the
//   next cycle when the die is idle or held; the candidate is offered the cycle the die is
//   quiet.
// Handshakes: rt_valid_i/rt_ready_o valid/ready; issued_i with issued_ck_i, ev_*, res_done_i,
//   chan_tmo_i and chan_rst_done_i pulses from the die engine.
module idn_sched_retry
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER
) (
    input logic clk_i,
    input logic rst_ni,
    input idn_ctl_t ctl_i,
    // Retry requests of this die
    input logic rt_valid_i,
    output logic rt_ready_o,
    input sch_rt_t rt_i,
    // Die state
    input logic quiet_i,  // nothing on the die or owed to it
    input logic in_reset_i,  // channel reset in progress
    input logic pres_i,  // an operation of the die is being built
    // Channel events of this die and the channel reset
    input logic ev_valid_i,
    input idn_op_ev_t ev_i,
    input logic chan_tmo_i,
    input logic chan_rst_done_i,
    // Dispatch: the operation taken last was accepted by the channel
    input logic issued_i,
    input sch_ck_e issued_ck_i,
    // Reservation of the re-read's slots
    output logic res_want_o,  // RT_RES: a reservation is wanted
    output logic [IDN_SECT_W:0] res_cnt_o,
    input logic res_done_i,  // the reservation of the sequence returned
    input idn_slot_t res_head_i,
    // State and candidate
    output logic act_o,  // a sequence is active (the die is exclusive)
    output logic wait_o,  // ... its request taken, waiting for the die to be quiet
    output logic cand_valid_o,
    output sch_cand_t cand_o,
    // The re-read timed out before its data came out: its chain is to be released (pulse)
    output logic rel_valid_o,
    output idn_res_rel_t rel_o
);

  typedef enum logic [3:0] {
    RT_IDLE   = 4'd0,
    RT_WAIT   = 4'd1,  // request taken, waiting for the die to be quiet
    RT_SETF   = 4'd2,
    RT_SETF_W = 4'd3,
    RT_RES    = 4'd4,
    RT_READ   = 4'd5,
    RT_READ_W = 4'd6,
    RT_HOLD   = 4'd7,  // exclusive between attempts
    RT_DEF    = 4'd8,
    RT_DEF_W  = 4'd9
  } rt_e;

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_sched_retry: illegal configuration");
  end

  rt_e rt_st_q, rt_st_d;
  sch_rt_t rt_q;
  sch_rt_t rt_nx_q;  // next request, taken while an attempt runs
  logic rt_nx_v_q;
  logic rt_head_v_q, rt_head_v_d;
  logic rt_intr_q, rt_intr_d;  // the sequence's operation on the die is cut by the reset
  logic rt_dd_q, rt_dd_d;  // the re-read's DATA_DONE was seen: its sectors landed
  logic rt_lvl_q, rt_lvl_d;  // a retry level was issued and not restored (by SET_FEAT or reset)
  idn_slot_t rt_head_q;
  logic opt_faddr;

  assign opt_faddr  = ctl_i.opt[IDN_OPT_RETRY_FADDR].en;
  assign act_o      = rt_st_q != RT_IDLE;
  assign wait_o     = rt_st_q == RT_WAIT;
  assign res_want_o = rt_st_q == RT_RES;

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_rt_cnt (
      .in_i (rt_q.req.sect_mask),
      .cnt_o(res_cnt_o)
  );

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------
  logic ev_rt, rt_in, rt_take, quiet, in_reset_q;
  assign quiet      = quiet_i;
  assign in_reset_q = in_reset_i;
  assign ev_rt      = ev_valid_i && (ev_i.tag[0] == rt_q.req.tag);
  assign rt_ready_o = !rt_nx_v_q;
  assign rt_in      = rt_valid_i && rt_ready_o;
  // The next request starts when the die is idle or held between attempts.
  assign rt_take    = rt_nx_v_q && ((rt_st_q == RT_IDLE) || (rt_st_q == RT_HOLD)) && !pres_i;

  always_comb begin
    rt_st_d     = rt_st_q;
    rt_head_v_d = rt_head_v_q;
    rt_intr_d   = rt_intr_q;
    rt_dd_d     = rt_dd_q;
    rt_lvl_d    = rt_lvl_q;
    case (rt_st_q)
      RT_WAIT: begin
        if (quiet && !in_reset_q) begin
          if (rt_q.req.done) begin
            // The restore runs exactly when the request asks for it, whatever the retry
            // feature address is now: the completion waits for the restore exactly then,
            // so a restore it does not wait for would let the tag be reused while an
            // operation of it is on the die.
            // Without restore, a level another tag's attempt set keeps the die held until
            // that tag's next request (its done request asks for the restore).
            if (rt_q.req.restore) begin
              rt_st_d = RT_DEF;
            end else begin
              rt_st_d = rt_lvl_q ? RT_HOLD : RT_IDLE;
            end
          end else if (opt_faddr) begin
            rt_st_d = RT_SETF;
          end else begin
            rt_st_d = rt_head_v_q ? RT_READ : RT_RES;
          end
        end
      end
      RT_SETF_W: begin
        if (ev_rt && (ev_i.kind == IDN_NOP_SET_FEAT)) begin
          if (ev_i.ev == IDN_EV_OP_DONE) begin
            rt_st_d = rt_head_v_q ? RT_READ : RT_RES;
          end else if (ev_i.ev == IDN_EV_TIMEOUT) begin
            // The attempt ends here; a chain it still holds (its re-read was cut by an
            // earlier channel reset and landed no sector) is released, never reused.
            rt_st_d     = RT_IDLE;
            rt_head_v_d = 1'b0;
          end
        end
      end
      RT_RES: begin
        if (res_done_i) begin
          rt_st_d = RT_READ;
        end
      end
      RT_READ_W: begin
        if (ev_rt && (ev_i.kind == IDN_NOP_READ)) begin
          if (ev_i.ev == IDN_EV_DATA_DONE) begin
            rt_dd_d = 1'b1;
          end else if (ev_i.ev == IDN_EV_OP_DONE) begin
            rt_st_d     = RT_HOLD;
            rt_head_v_d = 1'b0;
          end else if (ev_i.ev == IDN_EV_TIMEOUT) begin
            rt_st_d     = RT_IDLE;
            rt_head_v_d = 1'b0;
          end
        end
      end
      RT_DEF_W: begin
        if (ev_rt && (ev_i.kind == IDN_NOP_SET_FEAT) &&
            ((ev_i.ev == IDN_EV_OP_DONE) || (ev_i.ev == IDN_EV_TIMEOUT))) begin
          rt_st_d = RT_IDLE;
        end
      end
      default: ;
    endcase
    if (issued_i) begin
      case (issued_ck_i)
        CK_RT_SETF: begin
          rt_st_d  = RT_SETF_W;
          rt_lvl_d = 1'b1;
        end
        CK_RT_READ: begin
          rt_st_d = RT_READ_W;
          rt_dd_d = 1'b0;
        end
        CK_RT_DEF: begin
          rt_st_d  = RT_DEF_W;
          rt_lvl_d = 1'b0;
        end
        default: ;
      endcase
    end
    // A timeout on the channel: an operation of the sequence accepted before this cycle is
    // cut by the reset; one accepted in this cycle runs after the reset.
    if (chan_tmo_i) begin
      rt_intr_d = (rt_st_q == RT_SETF_W) || (rt_st_q == RT_READ_W) || (rt_st_q == RT_DEF_W);
    end
    if (chan_rst_done_i) begin
      // The reset restored the default read level: set the retry level again before the
      // re-read; a cut operation of the sequence is issued again. A re-read whose DATA_DONE
      // was seen is complete (its sectors landed and their slots may be freed already): the
      // attempt ends as on its OP_DONE and the chain is not used again.
      rt_intr_d = 1'b0;
      rt_dd_d   = 1'b0;
      // A SET_FEAT accepted in the TIMEOUT cycle runs after the reset: its level holds.
      rt_lvl_d  = (rt_st_q == RT_SETF_W) && !rt_intr_q;
      case (rt_st_q)
        RT_RES, RT_READ: rt_st_d = opt_faddr ? RT_SETF : rt_st_q;
        RT_SETF_W: begin
          if (rt_intr_q) rt_st_d = opt_faddr ? RT_SETF : (rt_head_v_q ? RT_READ : RT_RES);
        end
        RT_READ_W: begin
          if (rt_intr_q && rt_dd_q) begin
            rt_st_d     = RT_HOLD;
            rt_head_v_d = 1'b0;
          end else if (rt_intr_q) begin
            rt_st_d = opt_faddr ? RT_SETF : RT_READ;
          end
        end
        RT_DEF_W: begin
          if (rt_intr_q) rt_st_d = RT_DEF;
        end
        default:         ;
      endcase
    end
    if (res_done_i) begin
      rt_head_v_d = 1'b1;
    end
    if (rt_take) begin
      rt_st_d = RT_WAIT;
      // A copyback's attempt holds its chain from the start: no reservation.
      if (rt_nx_q.cb && !rt_nx_q.req.done) begin
        rt_head_v_d = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Candidate: the sequence's next operation once the die is quiet
  // ---------------------------------------------------------------------------------------
  function automatic sch_cand_t mk_rt_cand(sch_ck_e ck, sch_rt_t r, logic [7:0] faddr,
                                           logic [IDN_FEAT_W-1:0] fdata, idn_slot_t head);
    sch_cand_t c;
    logic      unused_fields;  // request fields the sequence uses outside the candidate
    unused_fields = ^{r.cb, r.head};
    c             = '0;
    c.ck          = ck;
    c.raw         = r.raw;
    c.block       = r.block;
    c.page        = r.page;
    c.t           = r.t;
    c.tag[0]      = r.req.tag;
    c.tag[1]      = r.req.tag;
    c.retry_idx   = r.req.retry_idx;
    if (ck == CK_RT_READ) begin
      c.kind = IDN_NOP_READ;
      c.retry = 1'b1;
      c.sect_mask = r.req.sect_mask;
      c.plane_mask = {
        |r.req.sect_mask[IDN_SMASK_W-1:IDN_SPP_MAX], |r.req.sect_mask[IDN_SPP_MAX-1:0]
      };
      c.head = head;
    end else begin
      c.kind       = IDN_NOP_SET_FEAT;
      c.plane_mask = r.plane_mask;
      c.feat_addr  = faddr;
      c.feat_data  = fdata;
    end
    return c;
  endfunction

  logic [           7:0] rt_faddr;
  logic [IDN_FEAT_W-1:0] rt_setf_data;

  assign rt_faddr = ctl_i.opt[IDN_OPT_RETRY_FADDR].code;
  assign rt_setf_data = ctl_i.retry_tab[rt_q.req.retry_idx];

  // The chain of an attempt that ends on a timeout: its re-read timed out in its busy
  // phase, before any sector landed, or its set features timed out while it still holds
  // the chain of a re-read that an earlier channel reset cut before DATA_DONE.
  assign rel_valid_o = ev_rt && (ev_i.ev == IDN_EV_TIMEOUT) && !rt_q.cb &&
                       (((rt_st_q == RT_READ_W) && (ev_i.kind == IDN_NOP_READ)) ||
                        ((rt_st_q == RT_SETF_W) && (ev_i.kind == IDN_NOP_SET_FEAT) &&
                         rt_head_v_q));
  assign rel_o = '{head_slot: rt_head_q, count: res_cnt_o};

  always_comb begin
    cand_valid_o = quiet && ((rt_st_q == RT_SETF) || (rt_st_q == RT_READ) || (rt_st_q == RT_DEF));
    unique case (rt_st_q)
      RT_READ: cand_o = mk_rt_cand(CK_RT_READ, rt_q, rt_faddr, rt_setf_data, rt_head_q);
      RT_DEF:  cand_o = mk_rt_cand(CK_RT_DEF, rt_q, rt_faddr, ctl_i.retry_default, rt_head_q);
      default: cand_o = mk_rt_cand(CK_RT_SETF, rt_q, rt_faddr, rt_setf_data, rt_head_q);
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_st_q     <= RT_IDLE;
      rt_head_v_q <= 1'b0;
      rt_intr_q   <= 1'b0;
      rt_dd_q     <= 1'b0;
      rt_lvl_q    <= 1'b0;
      rt_nx_v_q   <= 1'b0;
    end else begin
      rt_st_q     <= rt_st_d;
      rt_head_v_q <= rt_head_v_d;
      rt_intr_q   <= rt_intr_d;
      rt_dd_q     <= rt_dd_d;
      rt_lvl_q    <= rt_lvl_d;
      if (rt_in) begin
        rt_nx_v_q <= 1'b1;
      end else if (rt_take) begin
        rt_nx_v_q <= 1'b0;
      end
    end
  end

  // The request registers feed the sequence only through rt_st_q, which leaves RT_IDLE only
  // when a request was taken.
  always_ff @(posedge clk_i) begin
    if (rt_in) begin
      rt_nx_q <= rt_i;
    end
    if (rt_take) begin
      rt_q <= rt_nx_q;
    end
    if (res_done_i) begin
      rt_head_q <= res_head_i;
    end else if (rt_take && rt_nx_q.cb && !rt_nx_q.req.done) begin
      rt_head_q <= rt_nx_q.head;
    end
  end

`ifndef SYNTHESIS
  a_take_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rt_valid_i && !rt_ready_o |=> rt_valid_i);
  a_take_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rt_valid_i && !rt_ready_o |=> $stable(
      rt_i
  ));
  a_cand_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_o |-> act_o && quiet_i);
  a_res_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_done_i |-> act_o);
  // A copyback's attempt never reserves.
  a_cb_no_res :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_want_o |-> !rt_q.cb);

`endif

endmodule
