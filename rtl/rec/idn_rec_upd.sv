// idn_rec_upd: state update of the recovery engine (stage 1 of idn_rec).
// Function: from one input (command snoop, abort, scheduler event, DMA event or sector
//   result) and the tag's current state word, computes the new word and the outputs of the
//   pass: a delivery or a release, a slot free, a retry or done request, a completion and an
//   error log pulse. A read attempt ends when its sectors are resolved and its data is out;
//   channel events count only for the attempt they name. A command stopped by an abort or an
//   AXI error requests a release (sent by idn_rec behind its last delivery) and completes
//   after RELEASED, so no delivery of it can reach the DMA after the completion. A read that
//   times out after its data output began (landed_i, or its DATA_DONE) decides TIMEOUT and
//   completes only after its last sector result, as an aborted read does. A copyback runs
//   its read half as a read without deliveries or frees (its slots stay in the chain), every
//   attempt on the whole sector mask, and pushes its outcome once (cb_o: ok or not); its
//   program half waits for the DMA's answer and the program's end before the completion.
//   A CUT completes an aborted command ABORTED only when its program or erase never reached
//   the die (no program DATA_DONE, no SUSPENDED), else RESET_ABORT.
// Latency: combinational (idn_rec registers the input and the outputs).
// Handshakes: none; each push is taken by an output FIFO with room (checked by idn_rec).
module idn_rec_upd
  import idn_pkg::*;
  import idn_rec_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER
) (
    input  logic            clk_i,       // assertions only
    input  logic            rst_ni,      // assertions only
    input  rec_op_e         op_i,
    input  idn_tag_t        tag_i,
    input  rec_st_t         cur_i,
    input  idn_cmd_t        cmd_i,
    input  idn_op_ev_t      ev_i,
    input  logic            half_i,      // second pass of a merged event: tag[1]
    input  idn_dma_ev_t     dma_i,
    input  idn_sec_res_t    sec_i,
    input  logic            faddr_en_i,  // retry feature address enabled
    input  logic            rel_pend_i,  // a release of tag_i is requested and not yet sent
    input  logic            landed_i,    // a decode job of tag_i's current attempt was accepted
    output rec_st_t         nx_o,
    output idn_deliver_t    dlv_o,
    output logic            dlv_push_o,
    output logic            rel_set_o,   // request a release of tag_i
    output idn_free_req_t   fre_o,
    output logic            fre_push_o,
    output idn_retry_req_t  rtr_o,
    output logic            rtr_push_o,
    output idn_cpl_req_t    cpl_o,
    output logic            cpl_push_o,
    // Error log event (die timeout): its die (the source, or a copyback's destination)
    output idn_err_ev_t     err_o,
    output logic            err_push_o,
    // Copyback outcome to the scheduler
    output idn_cb_done_t    cb_o,
    output logic            cb_push_o,
    // XOR: poison of an accumulating read's context at its completion
    output idn_xor_poison_t xp_o,
    output logic            xp_push_o
);

  localparam int unsigned SPP = idn_spp(CFG);

  if (!idn_cfg_ok(CFG)) begin : g_cfg_check
    $fatal(1, "idn_rec_upd: illegal configuration");
  end

  function automatic logic kind_pe(idn_nop_e k);
    return (k == IDN_NOP_PROGRAM) || (k == IDN_NOP_ERASE);
  endfunction

  rec_st_t cur;
  rec_st_t nx;
  assign cur = cur_i;

  // Fields of the inputs that no rule reads (addresses, feature bytes, status byte).
  logic unused_in;
  // XOR control of a read: descriptor byte 15, carried in the command's feat_addr.
  idn_xor_ctl_t cmd_xctl;
  assign cmd_xctl  = idn_xor_ctl_t'(cmd_i.feat_addr);
  assign unused_in = ^{cmd_i, ev_i, dma_i, sec_i, cmd_xctl.clear, cmd_xctl.rsvd};

  // Sector results carry the dense sector index (p * SPP + i); the masks of the command, the
  // completion and the retry request use bit 16p + i.
  idn_smask_t sec_bit;
  assign sec_bit = idn_smask_t'(1) << idn_sect_to_bit(SPP, sec_i.sect);

  // Attempt of a channel event. The first read runs with retry = 0; retry attempt k (k >= 1,
  // k = retries once its request is sent) runs its set features and its re-read with entry
  // first + k - 1; the restore of the done request uses entry first + retries, which no
  // attempt of the command uses (at most 15 attempts). An event naming another attempt is
  // late (for instance the OP_DONE of an attempt that ended on DATA_DONE) and changes nothing.
  logic [IDN_RETRY_W-1:0] att_idx;
  logic [IDN_RETRY_W-1:0] def_idx;
  logic is_read, is_cb, rd_half, ev_att, ev_rd, ev_pg, ev_own, ev_setf, ev_restore;

  // A copyback's read half follows the read rules (attempts, retry sequence, timeout,
  // abort) on events of kind read; its program half takes the events of kind program.
  logic cmd_rd_half;  // the snooped command has a read (a read or a copyback)
  assign cmd_rd_half = (cmd_i.kind == IDN_NOP_READ) || (cmd_i.kind == IDN_NOP_COPYBACK);
  assign is_read = cur.kind == IDN_NOP_READ;
  assign is_cb = cur.kind == IDN_NOP_COPYBACK;
  assign rd_half = is_read || is_cb;
  assign att_idx = cur.pol.first + cur.retries - IDN_RETRY_W'(1);
  assign def_idx = cur.pol.first + cur.retries;
  assign ev_att     = (ev_i.retry == (cur.retries != '0)) &&
                      (!ev_i.retry || (ev_i.retry_idx == att_idx));
  assign ev_rd = rd_half && (ev_i.kind == IDN_NOP_READ) && ev_att;
  assign ev_pg = is_cb && (ev_i.kind == IDN_NOP_PROGRAM);
  assign ev_own = rd_half ? ev_rd : (ev_i.kind == cur.kind);
  assign ev_setf    = rd_half && (ev_i.kind == IDN_NOP_SET_FEAT) && cur.in_rt && !ev_i.retry &&
                      (ev_i.retry_idx == att_idx);
  assign ev_restore = rd_half && (ev_i.kind == IDN_NOP_SET_FEAT) && cur.rt_def && !ev_i.retry &&
                      (ev_i.retry_idx == def_idx);

  logic                good;
  logic                sec_ok;  // clean or corrected (a copyback's good sector)
  logic                cb_end;  // a copyback's program half and DMA answer are in
  logic                plane_fail;
  logic                attempt_done;
  logic                can_retry;
  logic                stopped;
  logic                dlv_done;
  logic                restore;
  logic [         1:0] my_planes;
  logic [IDN_CTOT_W:0] ctot_sum;

  assign good     = (sec_i.res == IDN_SR_CLEAN) || (sec_i.res == IDN_SR_CORRECTED) ||
                    (sec_i.res == IDN_SR_ERASED);
  assign sec_ok = (sec_i.res == IDN_SR_CLEAN) || (sec_i.res == IDN_SR_CORRECTED);
  assign ctot_sum = (IDN_CTOT_W + 1)'(cur.ctot) + (IDN_CTOT_W + 1)'(sec_i.cbits);
  // Planes of this tag in a merged event: tag[p] owns plane p.
  assign my_planes = (ev_i.tag[0] == ev_i.tag[1]) ? 2'b11 : (half_i ? 2'b10 : 2'b01);
  assign plane_fail = (ev_i.fail_planes & my_planes) != 2'b00;

  // Status of a CUT: ABORTED for an aborted command whose operation never reached the die
  // (removed while queued, its fetch failed or aborted, or flushed before its data input),
  // else RESET_ABORT (cut by a channel reset).
  idn_status_e cut_st;
  assign cut_st = (cur.aborted && !cur.on_die) ? IDN_ST_ABORTED : IDN_ST_RESET_ABORT;

  always_comb begin
    nx           = cur;
    dlv_o        = '0;
    fre_o        = '0;
    rtr_o        = '0;
    cpl_o        = '0;
    dlv_push_o   = 1'b0;
    rel_set_o    = 1'b0;
    fre_push_o   = 1'b0;
    rtr_push_o   = 1'b0;
    cpl_push_o   = 1'b0;
    xp_o         = '0;
    xp_push_o    = 1'b0;
    err_push_o   = 1'b0;
    err_o        = '0;
    err_o.code   = IDN_ERR_DIE_TMO;
    err_o.tag    = tag_i;
    err_o.die    = cur.die;
    cb_o         = '0;
    cb_push_o    = 1'b0;
    cb_end       = 1'b1;
    attempt_done = 1'b0;
    can_retry    = 1'b0;
    stopped      = 1'b0;
    dlv_done     = 1'b0;
    restore      = 1'b0;
    case (op_i)
      REC_OP_CMD: begin
        nx         = '0;
        nx.valid   = 1'b1;
        nx.kind    = cmd_i.kind;
        nx.raw     = cmd_i.raw;
        nx.t       = cmd_i.t;
        nx.die     = cmd_i.die;
        nx.pol     = cmd_i.retry;
        nx.pend    = cmd_rd_half ? cmd_i.sect_mask : '0;
        nx.status  = IDN_ST_OK;
        nx.smask   = (cmd_i.kind == IDN_NOP_COPYBACK) ? cmd_i.sect_mask : '0;
        nx.dst_die = cmd_i.dst_die;
        nx.pg_st   = IDN_ST_OK;
        nx.xacc    = (cmd_i.kind == IDN_NOP_READ) && !cmd_i.raw && (cmd_xctl.xop != IDN_XOP_NONE);
        // An accumulating program: its fetch streams into the context (the DMA ends it).
        nx.xacc    = nx.xacc || ((cmd_i.kind == IDN_NOP_PROGRAM) && (cmd_xctl.xop == IDN_XOP_ACC));
        nx.xctx    = cmd_xctl.ctx;
      end
      REC_OP_ABORT: begin
        // The DMA holds the tag stopped from the abort pulse on; the release sent before
        // the completion ends that (again, if an earlier release may have passed it). With
        // no command nothing is owed: the DMA's stop state of the tag ends when the front
        // end accepts the tag's next command.
        if (cur.valid) begin
          nx.aborted  = 1'b1;
          nx.rel_need = 1'b1;
        end
      end
      REC_OP_SEC: begin
        fre_o.slot = sec_i.slot;
        if (cur.valid && is_cb) begin
          // Every slot of a copyback stays in its chain, whatever the result, until the
          // destination channel programs it or the DMA discards the chain: no delivery and
          // no free, also for a sector not pending. An erased sector is a failure (it reads
          // the same at every level, and copying it would write a valid code of all ones).
          if ((cur.pend & sec_bit) != '0) begin
            nx.pend = cur.pend & ~sec_bit;
            if (sec_ok) begin
              nx.ctot = ctot_sum[IDN_CTOT_W] ? '1 : ctot_sum[IDN_CTOT_W-1:0];
              nx.cmax = (sec_i.cbits > cur.cmax) ? sec_i.cbits : cur.cmax;
            end else begin
              nx.fail   = cur.fail | sec_bit;
              nx.erased = cur.erased | ((sec_i.res == IDN_SR_ERASED) ? sec_bit : '0);
            end
          end
        end else if (cur.valid && is_read && ((cur.pend & sec_bit) != '0)) begin
          nx.pend = cur.pend & ~sec_bit;
          if (good && !cur.axi_err && !cur.aborted && !cur.fin && !cur.tmo) begin
            dlv_push_o   = 1'b1;
            dlv_o.slot   = sec_i.slot;
            dlv_o.tag    = tag_i;
            dlv_o.sect   = sec_i.sect;
            dlv_o.erased = sec_i.res == IDN_SR_ERASED;
            dlv_o.raw    = cur.raw;
            dlv_o.t      = cur.t;
            // The accumulate's final sector: no other sector of the attempt is unresolved
            // and none failed, so every other selected sector has been delivered.
            dlv_o.xlast  = cur.xacc && (nx.pend == '0) && (cur.fail == '0);
            nx.xdone     = cur.xdone || dlv_o.xlast;
            nx.nsent     = cur.nsent + 1'b1;
            nx.ctot      = ctot_sum[IDN_CTOT_W] ? '1 : ctot_sum[IDN_CTOT_W-1:0];
            nx.cmax      = (sec_i.cbits > cur.cmax) ? sec_i.cbits : cur.cmax;
            nx.erased    = cur.erased | ((sec_i.res == IDN_SR_ERASED) ? sec_bit : '0);
          end else begin
            fre_push_o = 1'b1;
            nx.fail    = cur.fail | (good ? '0 : sec_bit);
          end
        end else begin
          // Not expected (command gone, stopped, or a repeated sector): release the slot.
          fre_push_o = 1'b1;
        end
      end
      REC_OP_DMA: begin
        case (dma_i.ev)
          IDN_DEV_DELIVERED: nx.nack = cur.nack + 1'b1;
          IDN_DEV_AXI_ERR: begin
            if (cur.valid) begin
              nx.axi_err  = 1'b1;
              nx.rel_need = 1'b1;
              nx.status   = IDN_ST_AXI_ERR;
            end
          end
          // A copyback's fetch is answered by PROG_READY (re-encoded) or DRAINED (discarded,
          // or the re-encode was aborted). A program's PROG_READY or DRAINED also ends its
          // accumulate (XOR stream 0: fetched whole, or failed).
          IDN_DEV_DRAINED: begin
            nx.drained = cur.valid;
            nx.cb_dma  = cur.cb_dma || (cur.valid && is_cb);
            nx.xdone   = cur.xdone || !is_read;
          end
          IDN_DEV_PROG_READY: begin
            nx.cb_dma = cur.cb_dma || (cur.valid && is_cb);
            nx.xdone  = cur.xdone || !is_read;
          end
          // A parity program of a poisoned XOR context: stopped as by an AXI error.
          IDN_DEV_XOR_POISON: begin
            if (cur.valid) begin
              nx.axi_err  = 1'b1;
              nx.rel_need = 1'b1;
              nx.status   = IDN_ST_XOR_POISONED;
            end
          end
          IDN_DEV_RELEASED: begin
            if (cur.valid && (cur.rel_out != '0)) nx.rel_out = cur.rel_out - 1'b1;
          end
          default: ;
        endcase
      end
      REC_OP_EV: begin
        case (ev_i.ev)
          // A read's DATA_DONE: its data is out. A program's or an erase's (a copyback's
          // program half's): its last confirm was issued, so the page or block is being
          // written or erased, whatever comes next.
          IDN_EV_DATA_DONE: begin
            if (rd_half && ev_own) nx.data_out = 1'b1;
            if (ev_pg || (!rd_half && ev_own && kind_pe(cur.kind))) begin
              nx.on_die = cur.valid;
            end
          end
          // A suspend took effect on the program or erase (the event names its tags): it is on
          // the die. Reads are never suspended, so for a copyback it is the program half.
          IDN_EV_SUSPENDED: begin
            if (kind_pe(cur.kind) || is_cb) nx.on_die = cur.valid;
          end
          IDN_EV_OP_DONE: begin
            if (ev_pg) begin
              // The copyback's program ended; no retry of a failed program (the source page
              // still holds the data).
              if (!cur.pg_end) begin
                nx.pg_end  = 1'b1;
                nx.pg_st   = plane_fail ? IDN_ST_PROG_FAIL : IDN_ST_OK;
                nx.pg_fail = ev_i.fail_planes & my_planes;
              end
            end else if (rd_half) begin
              if (ev_own) nx.data_out = 1'b1;
              if (ev_setf) nx.lvl_set = 1'b1;
              if (ev_restore) begin
                nx.rt_def  = 1'b0;
                nx.lvl_set = 1'b0;
              end
            end else if (ev_own && !cur.fin && !cur.axi_err) begin
              nx.fin = 1'b1;
              if (kind_pe(cur.kind) && plane_fail) begin
                nx.status = (cur.kind == IDN_NOP_PROGRAM) ? IDN_ST_PROG_FAIL : IDN_ST_ERASE_FAIL;
                nx.result = IDN_SMASK_W'(ev_i.fail_planes & my_planes);
              end else if (!kind_pe(cur.kind)) begin
                nx.result = IDN_SMASK_W'(ev_i.result);
              end
            end
          end
          IDN_EV_TIMEOUT: begin
            if (ev_pg) begin
              // The copyback's program timed out (its channel is reset): logged with the
              // destination die.
              if (!cur.pg_end) begin
                nx.pg_end  = 1'b1;
                nx.pg_st   = IDN_ST_TIMEOUT;
                err_push_o = cur.valid;
                err_o.die  = cur.dst_die;
              end
            end else if (ev_restore) begin
              // The restore timed out: the channel reset restores the default level.
              nx.rt_def  = 1'b0;
              nx.lvl_set = 1'b0;
              err_push_o = cur.valid;
            end else if ((ev_own || ev_setf) && !cur.fin && !cur.tmo) begin
              // The channel reset restores the default level; the sequence ends here. A read
              // whose data output began (a sector landed, or DATA_DONE / OP_DONE of the
              // attempt) may still have sector results on their way: its outcome is TIMEOUT,
              // but it completes only once every selected sector of the attempt has its
              // result, as an aborted read does, so no result reaches a later command of the
              // tag. A read whose data never came out has no result to wait for. An AXI
              // error is kept, whichever of the two came first.
              nx.status  = cur.axi_err ? IDN_ST_AXI_ERR : IDN_ST_TIMEOUT;
              nx.in_rt   = 1'b0;
              nx.lvl_set = 1'b0;
              err_push_o = cur.valid;
              if (rd_half && ev_own && (cur.data_out || landed_i)) begin
                nx.tmo = 1'b1;
              end else begin
                nx.fin = 1'b1;
              end
            end
          end
          IDN_EV_CUT: begin
            // A program whose fetch failed is cut by the scheduler after the DMA freed its
            // slots; the DMA's AXI_ERR and DRAINED events may come before or after the CUT.
            // An AXI error keeps its status and completes once both have arrived.
            // A copyback's program entry is cut after a discard or an aborted re-encode, by
            // an abort before the grant, or by a reset of its channel after its issue; its
            // read entry only by an abort before the grant, when no chain exists and no
            // outcome is owed (the scheduler cuts the program entry with it).
            // An aborted program or erase completes ABORTED only while it never reached the
            // die; one cut by a channel reset after its last confirm (or while suspended)
            // leaves its page or block in doubt: RESET_ABORT, as without an abort.
            nx.cut = 1'b1;
            if (ev_pg) begin
              if (!cur.pg_end) begin
                nx.pg_end = 1'b1;
                nx.pg_st  = cut_st;
              end
            end else if (is_cb) begin
              if ((ev_i.kind == IDN_NOP_READ) && !cur.fin) begin
                nx.fin      = 1'b1;
                nx.cb_nochn = 1'b1;
                nx.status   = cut_st;
              end
            end else if (!cur.axi_err && !cur.tmo) begin
              nx.fin    = 1'b1;
              nx.status = cut_st;
            end
          end
          default: ;
        endcase
      end
      default: ;
    endcase

    if ((op_i != REC_OP_NONE) && (op_i != REC_OP_CMD) && nx.valid) begin
      // Read attempt outcome.
      attempt_done = rd_half && !nx.fin && nx.data_out && (nx.pend == '0);
      // A copyback with an erased sector is not retried: it reads erased at every level.
      can_retry = (nx.fail != '0) && nx.pol.en && (nx.retries < nx.pol.attempts) &&
                  faddr_en_i && !nx.axi_err && !nx.aborted && !nx.tmo &&
                  !(is_cb && (nx.erased != '0));
      if (rd_half && !nx.fin && nx.tmo && (nx.pend == '0)) begin
        // A read that timed out after its data output began: the last result of the attempt
        // is back (its data output never ends: the channel reset flushed it). The status
        // stays TIMEOUT (an AXI error or abort meanwhile adds its release).
        nx.fin = 1'b1;
      end else if (rd_half && !nx.fin && nx.aborted && nx.data_out && (nx.pend == '0)) begin
        // Aborted reads stop at the next safe point. Every selected sector still has exactly
        // one result (decoded, or DROPPED by the codec when the channel cut or discarded
        // it), whose slot is freed here; the outcome waits for all of them, so no result of
        // this command can reach a later command of the tag and every slot is freed once.
        nx.fin    = 1'b1;
        nx.status = IDN_ST_ABORTED;
      end else if (attempt_done && can_retry) begin
        rtr_push_o      = 1'b1;
        rtr_o.tag       = tag_i;
        rtr_o.retry_idx = nx.pol.first + nx.retries;
        rtr_o.sect_mask = is_cb ? nx.smask : nx.fail;
        nx.retries      = nx.retries + 1'b1;
        nx.pend         = rtr_o.sect_mask;
        nx.fail         = '0;
        if (is_cb) begin
          // A copyback re-reads its whole selection onto its one chain; the attempt's masks
          // and corrected-bit figures describe the attempt whose data is programmed.
          nx.erased = '0;
          nx.ctot   = '0;
          nx.cmax   = '0;
        end
        nx.data_out = 1'b0;
        nx.in_rt    = 1'b1;
      end else if (attempt_done) begin
        // Also when the retry feature address was disabled during the sequence: the
        // outcome the command has now.
        nx.fin = 1'b1;
        if (!nx.axi_err) begin
          nx.status = (nx.fail != '0) ? IDN_ST_UNCORR : IDN_ST_OK;
          nx.result = nx.fail;
        end
      end
      // A program stopped by an AXI error completes once nothing is in flight (DRAINED) and
      // the scheduler has dropped it (CUT).
      if (!rd_half && nx.axi_err && nx.drained && nx.cut) begin
        nx.fin = 1'b1;
      end
      // The default read level is restored once the sequence ends, whatever the outcome. The
      // done request asks for the restore when the level was changed or the address is
      // enabled; the scheduler then runs it even if the address is disabled meanwhile, and
      // the completion waits for its end, so the tag is not reused while an operation of it
      // is on a die.
      restore = nx.lvl_set || faddr_en_i;
      if (nx.fin && nx.in_rt && !rtr_push_o) begin
        rtr_push_o      = 1'b1;
        rtr_o.tag       = tag_i;
        rtr_o.retry_idx = nx.pol.first + nx.retries;
        rtr_o.done      = 1'b1;
        rtr_o.restore   = restore;
        nx.in_rt        = 1'b0;
        nx.rt_def       = restore;
      end
      // A stopped command sends its release behind its last delivery (none is pushed once
      // it is stopped); RELEASED then says every delivery of it has retired in the DMA.
      stopped = nx.axi_err || nx.aborted;
      // Copyback outcome, pushed once when the read half decides it: ok when every sector of
      // the attempt is clean or corrected and the command is not stopped (a stopped read
      // decides ABORTED), else the failure, whose fetch discards the chain. None when the
      // read entry was cut while queued: no chain exists.
      if (is_cb && nx.fin && !nx.cb_sent && !nx.cb_nochn) begin
        cb_push_o  = 1'b1;
        cb_o.tag   = tag_i;
        cb_o.ok    = nx.status == IDN_ST_OK;
        nx.cb_sent = 1'b1;
      end
      // A copyback ends once its program half has ended and, when an outcome was sent, the
      // DMA has answered its fetch; an aborted one requests its release only then, so
      // RELEASED is its last event.
      cb_end = !is_cb || (nx.pg_end && (!nx.cb_sent || nx.cb_dma));
      // A request that finds a release of the tag not yet sent is merged with it (one
      // release after both stops suffices, and one RELEASED answers it); it is counted
      // unless this command counted it already (a pending release of the tag is always
      // this command's own: an abort of an idle tag owes none).
      if (nx.fin && cb_end && stopped && nx.rel_need) begin
        rel_set_o   = 1'b1;
        nx.rel_need = 1'b0;
        if (!rel_pend_i || (nx.rel_out == '0)) nx.rel_out = nx.rel_out + 1'b1;
      end
      // Deliveries are resolved when each was acknowledged, or, for a stopped command, when
      // every release was answered (a stopped delivery reports no DELIVERED).
      dlv_done = stopped ? (!nx.rel_need && (nx.rel_out == '0)) : (nx.nsent == nx.nack);
      if (nx.fin && cb_end && dlv_done && !nx.in_rt && !nx.rt_def) begin
        cpl_push_o = 1'b1;
        cpl_o.tag = tag_i;
        // An abort that came after the outcome was decided may have cut deliveries in the
        // DMA: a command with a delivery not acknowledged completes ABORTED.
        cpl_o.status      = (nx.aborted && (nx.nsent != nx.nack) && (nx.status != IDN_ST_AXI_ERR))
                            ? IDN_ST_ABORTED : nx.status;
        cpl_o.result = nx.result;
        cpl_o.erased_mask = nx.erased;
        cpl_o.tot_cbits = nx.ctot;
        cpl_o.max_cbits = nx.cmax;
        cpl_o.retries = 8'(nx.retries);
        // Copyback: the read's failure (the program was never issued), else the program's
        // status (ABORTED or RESET_ABORT after a CUT, TIMEOUT, PROG_FAIL with its planes).
        if (is_cb && (nx.status == IDN_ST_OK)) begin
          cpl_o.status = nx.pg_st;
          cpl_o.result = (nx.pg_st == IDN_ST_PROG_FAIL) ? IDN_SMASK_W'(nx.pg_fail) : '0;
        end
        nx.valid = 1'b0;
        // XOR: every accumulate sends its outcome at its completion (done: the engine's
        // outcome count falls), poisoning its context (clean low) when the status is not OK,
        // whatever ended it and whether or not a word of it reached the context (a member
        // that failed leaves the stripe incomplete). The engine keeps the context from its
        // waiters and clears until this outcome, so the poison is in the flag before any
        // waiter of this accumulate reads it. One that ends without its final word (a read
        // without its final sector's delivery; a program the DMA never fetched) also
        // cancels its words.
        xp_push_o = nx.xacc;
        xp_o.ctx = nx.xctx;
        xp_o.cancel = !nx.xdone;
        xp_o.done = 1'b1;
        xp_o.clean = (cpl_o.status == IDN_ST_OK);
      end
    end
  end

  assign nx_o = nx;

`ifndef SYNTHESIS
  a_rel_out_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (op_i != REC_OP_NONE) && cur_i.valid |-> cur_i.rel_out != '1)
  else $error("idn_rec_upd: too many releases outstanding");
  a_one_retry_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rtr_push_o && rtr_o.done |-> (rtr_o.sect_mask == '0))
  else $error("idn_rec_upd: a done request with sectors");
  a_dlv_only_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dlv_push_o |-> cur_i.valid && !cur_i.aborted && !cur_i.axi_err && !dlv_o.stop_end)
  else $error("idn_rec_upd: a delivery of a stopped command");
  a_tmo_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_push_o && cur_i.tmo |-> (nx_o.pend == '0))
  else $error("idn_rec_upd: a timed-out read completed with sector results to come");
  a_tmo_no_dlv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dlv_push_o |-> !cur_i.tmo)
  else $error("idn_rec_upd: a delivery of a timed-out read");
  a_xlast_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dlv_push_o && dlv_o.xlast |-> !cur_i.xdone)
  else $error("idn_rec_upd: a second final sector of an accumulate");
  // Copyback: no delivery and no free of its sector results; the outcome pushed once, only
  // by a copyback, and before its completion unless its read entry was cut while queued;
  // the DMA's answer comes only to a fetch, which follows the outcome.
  a_cb_no_dlv_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dlv_push_o || fre_push_o) |-> !(cur_i.valid && is_cb))
  else $error("idn_rec_upd: a delivery or free of a copyback's sector");
  a_cb_push_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cb_push_o |-> cur_i.valid && is_cb && !cur_i.cb_sent && !cur_i.cb_nochn)
  else $error("idn_rec_upd: a second copyback outcome, or one of another kind");
  a_cb_cpl_after_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_push_o && is_cb |-> nx_o.cb_sent || nx_o.cb_nochn)
  else $error("idn_rec_upd: a copyback completed without its outcome");
  a_cb_dma_after_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (op_i == REC_OP_DMA) && cur_i.valid && is_cb &&
    ((dma_i.ev == IDN_DEV_PROG_READY) || (dma_i.ev == IDN_DEV_DRAINED)) |-> cur_i.cb_sent)
  else $error("idn_rec_upd: a DMA answer to a copyback before its outcome was sent");
  a_dlv_only_sec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dlv_push_o || fre_push_o) |-> (op_i == REC_OP_SEC))
  else $error("idn_rec_upd: a delivery or free outside a sector result");
`endif

endmodule
