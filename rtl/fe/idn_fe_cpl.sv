// idn_fe_cpl: completion writer for the four completion rings.
// Function: completion requests (idn_cpl_req_t) are stored by tag and linked into a list per
//   ring (idn_fe_cpl_store), so a full ring holds only its own completions. Each ring also
//   has one slot for an INVALID completion from the dispatch unit. A ring is served when
//   it has a completion, is enabled, not stopped and not full (tail + 1 == head doorbell);
//   its entry (idn_cpl_t, phase bit 1 on the first pass, flipping on every wrap) is
//   written through the AXI write client at base + 16 * tail: one beat with 16 byte
//   strobes at 512 bits, 16 / (AXI_DW / 8) beats otherwise. Up to NIF writes are in
//   flight; cplw_o marks the tag when its write is issued; after the write response the
//   tag is freed and cpl_ev_o pulses. A write error stops the ring (CQ write error event)
//   until cq_restart; the entry keeps its in-flight slot, index and phase and is written
//   again first after the restart, so the ring has no hole.
// Latency: request accepted to AXI write request about 5 cycles; one completion per
//   4 + beats cycles; response to cpl_ev_o 1 cycle.
// Handshakes: cpl_req and the AXI client valid/ready; the error event valid/ready (write
//   responses wait while it is pending); cpl_ev_o and free_o are pulses.
module idn_fe_cpl #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               mem_req_t  = logic,
    parameter  type               mem_wdat_t = logic,
    parameter  type               mem_wrsp_t = logic,
    localparam int unsigned       NCQ        = CFG.NUM_CQ,
    localparam int unsigned       RW         = idn_pkg::IDN_RIDX_W,
    localparam int unsigned       META_W     = 5
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Ring registers and status
    input  idn_pkg::idn_ring_regs_t [   NCQ-1:0]         ring_regs_i,
    output logic                    [   NCQ-1:0][RW-1:0] cq_tail_o,
    output logic                    [   NCQ-1:0]         cq_stopped_o,
    // Completion requests (recovery engine)
    input  idn_pkg::idn_cpl_req_t                        cpl_req_i,
    input  logic                                         cpl_req_valid_i,
    output logic                                         cpl_req_ready_o,
    // INVALID completions (dispatch)
    output logic                    [   NCQ-1:0]         inv_free_o,
    input  logic                                         inv_push_i,
    input  logic                    [       1:0]         inv_ring_i,
    input  idn_pkg::idn_tag_t                            inv_tag_i,
    input  logic                                         inv_tag_ok_i,
    input  logic                    [       1:0]         inv_cls_i,
    input  logic                                         inv_irq_i,
    // Tag table
    output logic                                         meta_rd_en_o,
    output idn_pkg::idn_tag_t                            meta_rd_tag_o,
    input  logic                    [META_W-1:0]         meta_rd_data_i,
    output logic                                         free_o,
    output idn_pkg::idn_tag_t                            free_tag_o,
    output logic                                         cplw_o,
    output idn_pkg::idn_tag_t                            cplw_tag_o,
    // AXI master write client
    output mem_req_t                                     wr_req_o,
    output logic                                         wr_req_valid_o,
    input  logic                                         wr_req_ready_i,
    output mem_wdat_t                                    wr_dat_o,
    output logic                                         wr_dat_valid_o,
    input  logic                                         wr_dat_ready_i,
    input  mem_wrsp_t                                    wr_rsp_i,
    input  logic                                         wr_rsp_valid_i,
    output logic                                         wr_rsp_ready_o,
    // Events
    output idn_pkg::idn_cpl_ev_t                         cpl_ev_o,
    output logic                                         cpl_ev_valid_o,
    output logic                                         err_valid_o,
    input  logic                                         err_ready_i,
    output idn_pkg::idn_tag_t                            err_tag_o,
    output logic                    [       1:0]         err_ring_o,
    output logic                    [    RW-1:0]         err_ridx_o
);

  import idn_pkg::*;

  localparam int unsigned NT = CFG.NUM_TAGS;
  localparam int unsigned TW = $clog2(NT);
  localparam int unsigned NIF = 8;  // completion writes in flight
  localparam int unsigned IF_W = $clog2(NIF);
  localparam int unsigned BPB = CFG.AXI_DW / 8;
  localparam int unsigned CPL_B = IDN_CPL_BYTES;  // 16
  localparam int unsigned BEATS = (BPB >= CPL_B) ? 1 : CPL_B / BPB;
  localparam int unsigned LANES = (BPB >= CPL_B) ? BPB / CPL_B : 1;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned CPL_LSB = $clog2(CPL_B);  // 4

  if ((NCQ != 4) || (CFG.AXI_DW > 1024)) begin : g_check_rings
    $fatal(1, "idn_fe_cpl: needs four rings and AXI_DW of at most 1024");
  end
  if (IDN_MCTX_W < IF_W) begin : g_check_ctx
    $fatal(1, "idn_fe_cpl: context too narrow");
  end

  // Stored completion: everything but the tag, plus the meta data.
  typedef struct packed {
    logic [7:0]             status;
    logic [IDN_SMASK_W-1:0] result;
    logic [IDN_SMASK_W-1:0] erased_mask;
    logic [IDN_CTOT_W-1:0]  tot_cbits;
    logic [IDN_CBITS_W-1:0] max_cbits;
    logic [7:0]             retries;
    logic [1:0]             cls;
    logic                   irq;
  } entry_t;

  // ---------------------------------------------------------------------------------------
  // Completion store: acceptance, entry RAM by tag, ring lists
  // ---------------------------------------------------------------------------------------
  logic   [NCQ-1:0]         lst_avail;  // the ring's list has a head to serve
  logic   [NCQ-1:0][TW-1:0] lst_head;
  logic                     pop;
  logic   [    1:0]         pop_ring;
  logic                     ram_rd;
  logic                     issue_rt;
  logic   [ TW-1:0]         rt_tag;
  entry_t                   ram_entry;

  idn_fe_cpl_store #(
      .CFG    (CFG),
      .entry_t(entry_t)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cpl_req_i      (cpl_req_i),
      .cpl_req_valid_i(cpl_req_valid_i),
      .cpl_req_ready_o(cpl_req_ready_o),
      .meta_rd_en_o   (meta_rd_en_o),
      .meta_rd_tag_o  (meta_rd_tag_o),
      .meta_rd_data_i (meta_rd_data_i),
      .avail_o        (lst_avail),
      .head_o         (lst_head),
      .pop_i          (pop),
      .pop_ring_i     (pop_ring),
      .rd_en_i        (ram_rd),
      .rd_by_tag_i    (issue_rt),
      .rd_tag_i       (rt_tag),
      .entry_o        (ram_entry)
  );

  // ---------------------------------------------------------------------------------------
  // Issue state machine
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    S_IDLE,  // select a ring and a source
    S_FORM,  // entry data available: form the request and the entry
    S_REQ,   // request waits for the client port
    S_DATA   // data beats
  } state_e;

  state_e                      state_q;
  logic   [       1:0]         ring_q;
  logic                        src_inv_q;  // the entry comes from the invalid slot
  logic   [       7:0]         tagf_q;  // tag as written (invalid tags may be out of range)
  logic                        tag_ok_q;
  logic   [    RW-1:0]         ridx_q;
  logic                        phase_q;
  logic   [  IF_W-1:0]         slot_q;
  entry_t                      ent_q;  // invalid slot entry, or the RAM read
  logic   [     127:0]         cpl_q;
  logic   [LANE_W-1:0]         lane_q;
  logic   [BEAT_W-1:0]         beat_q;

  // Ring state
  logic   [   NCQ-1:0][RW-1:0] tail_q;
  logic   [   NCQ-1:0]         phase_r_q;
  logic   [   NCQ-1:0]         stop_q;
  logic   [   NCQ-1:0]         full;
  logic   [   NCQ-1:0]         has_cpl;
  logic   [   NCQ-1:0]         cand;
  logic   [   NCQ-1:0]         gnt;
  logic   [       1:0]         gnt_idx;
  logic                        issue;

  // Invalid slots
  logic   [   NCQ-1:0]         inv_v_q;
  logic   [   NCQ-1:0][   7:0] inv_tag_full_q;
  logic   [   NCQ-1:0]         inv_ok_q;
  logic   [   NCQ-1:0][   1:0] inv_cls_q;
  logic   [   NCQ-1:0]         inv_irq_q;

  // In-flight writes
  logic   [   NIF-1:0]         if_free_q;
  logic   [  IF_W-1:0]         if_idx;
  logic                        if_none;
  logic   [   NIF-1:0][   7:0] if_tag_q;
  logic   [   NIF-1:0]         if_tag_ok_q;
  logic   [   NIF-1:0][   1:0] if_ring_q;
  logic   [   NIF-1:0][RW-1:0] if_ridx_q;
  logic   [   NIF-1:0][   1:0] if_cls_q;
  logic   [   NIF-1:0]         if_irq_q;
  logic   [   NIF-1:0]         if_err_q;
  logic   [   NIF-1:0]         if_inv_q;  // entry from an invalid slot
  logic   [   NIF-1:0]         if_phase_q;
  logic   [   NIF-1:0]         if_retry_q;  // write failed: rewrite after the ring restarts
  logic   [   NIF-1:0]         rt_cand;
  logic   [  IF_W-1:0]         rt_idx;
  logic                        rt_none;

  function automatic logic [RW:0] ring_mask(logic [4:0] size);
    return ((RW + 1)'(1) << size) - (RW + 1)'(1);
  endfunction

  always_comb begin
    for (int unsigned r = 0; r < NCQ; r++) begin
      logic [RW:0] mask;
      mask = ring_mask(ring_regs_i[r].cq_size);
      full[r]    = ((((RW + 1)'(tail_q[r]) + (RW + 1)'(1)) & mask) ==
                    ((RW + 1)'(ring_regs_i[r].cq_head) & mask));
      has_cpl[r] = inv_v_q[r] || lst_avail[r];
      cand[r]    = (state_q == S_IDLE) && has_cpl[r] && !stop_q[r] && !full[r] && !if_none &&
          (ring_regs_i[r].cq_size != '0) && (ring_regs_i[r].cq_size <= 5'(RW));
    end
  end

  // Failed entries of restarted rings go first; they keep their slot, index and phase.
  always_comb begin
    for (int unsigned i = 0; i < NIF; i++) begin
      rt_cand[i] = (state_q == S_IDLE) && if_retry_q[i] && !stop_q[if_ring_q[i]];
    end
  end

  idn_lzc #(
      .WIDTH       (NIF),
      .MODE_LEADING(1'b0)
  ) u_rt_ffs (
      .in_i   (rt_cand),
      .cnt_o  (rt_idx),
      .empty_o(rt_none)
  );
  assign issue_rt = !rt_none;

  idn_rr_arb #(
      .N(NCQ)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cand & {NCQ{rt_none}}),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (issue),
      .lock_i   (1'b0)
  );

  assign issue    = (gnt != '0);
  assign pop      = issue && !inv_v_q[gnt_idx];
  assign pop_ring = gnt_idx;
  assign ram_rd   = pop || (issue_rt && !if_inv_q[rt_idx]);
  assign rt_tag   = if_tag_q[rt_idx][TW-1:0];

  idn_lzc #(
      .WIDTH       (NIF),
      .MODE_LEADING(1'b0)
  ) u_if_ffs (
      .in_i   (if_free_q),
      .cnt_o  (if_idx),
      .empty_o(if_none)
  );

  // Invalid slots: filled by the dispatch unit, emptied when served.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_v_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NCQ; r++) begin
        if (inv_push_i && (inv_ring_i == 2'(r))) begin
          inv_v_q[r] <= 1'b1;
        end else if (issue && (gnt_idx == 2'(r)) && inv_v_q[r]) begin
          inv_v_q[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NCQ; r++) begin
      if (inv_push_i && (inv_ring_i == 2'(r))) begin
        inv_tag_full_q[r] <= inv_tag_i;
        inv_ok_q[r]       <= inv_tag_ok_i;
        inv_cls_q[r]      <= inv_cls_i;
        inv_irq_q[r]      <= inv_irq_i;
      end
    end
  end

  assign inv_free_o = ~inv_v_q;

  // Tail and phase: advanced when an entry is selected, so later entries go behind it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q    <= '0;
      phase_r_q <= '1;
    end else begin
      for (int unsigned r = 0; r < NCQ; r++) begin
        if (issue && (gnt_idx == 2'(r))) begin
          if ((RW + 1)'(tail_q[r]) == ring_mask(ring_regs_i[r].cq_size)) begin
            tail_q[r]    <= '0;
            phase_r_q[r] <= !phase_r_q[r];
          end else begin
            tail_q[r] <= tail_q[r] + RW'(1);
          end
        end else if (ring_regs_i[r].cq_size == '0) begin
          // A disabled ring starts again at entry 0 with phase 1.
          tail_q[r]    <= '0;
          phase_r_q[r] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request, data and the in-flight table
  // ---------------------------------------------------------------------------------------
  idn_cpl_t                  cpl;
  entry_t                    ent;
  logic     [           7:0] cpl_tag;
  logic     [CFG.AXI_AW-1:0] cpl_addr;

  assign ent     = src_inv_q ? ent_q : ram_entry;
  assign cpl_tag = tagf_q;

  always_comb begin
    cpl             = '0;
    cpl.phase       = phase_q;
    cpl.max_cbits   = ent.max_cbits;
    cpl.tot_cbits   = ent.tot_cbits;
    cpl.erased_mask = ent.erased_mask;
    cpl.result      = ent.result;
    cpl.retries     = ent.retries;
    cpl.sq          = 8'(ring_q);
    cpl.status      = ent.status;
    cpl.tag         = cpl_tag;
    cpl_addr        = ring_regs_i[ring_q].cq_base + (CFG.AXI_AW'(ridx_q) << CPL_LSB);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= S_IDLE;
      wr_req_valid_o <= 1'b0;
      wr_dat_valid_o <= 1'b0;
      beat_q         <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (issue || issue_rt) state_q <= S_FORM;
        end
        S_FORM: begin
          state_q        <= S_REQ;
          wr_req_valid_o <= 1'b1;
        end
        S_REQ: begin
          if (wr_req_ready_i) begin
            state_q        <= S_DATA;
            wr_req_valid_o <= 1'b0;
            wr_dat_valid_o <= 1'b1;
            beat_q         <= '0;
          end
        end
        S_DATA: begin
          if (wr_dat_ready_i) begin
            if (beat_q == BEAT_W'(BEATS - 1)) begin
              state_q        <= S_IDLE;
              wr_dat_valid_o <= 1'b0;
            end else begin
              beat_q <= beat_q + BEAT_W'(1);
            end
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_rt) begin
      ring_q       <= if_ring_q[rt_idx];
      src_inv_q    <= if_inv_q[rt_idx];
      tagf_q       <= if_tag_q[rt_idx];
      tag_ok_q     <= if_tag_ok_q[rt_idx];
      ridx_q       <= if_ridx_q[rt_idx];
      phase_q      <= if_phase_q[rt_idx];
      slot_q       <= rt_idx;
      ent_q        <= '0;
      ent_q.status <= 8'(IDN_ST_INVALID);
      ent_q.cls    <= if_cls_q[rt_idx];
      ent_q.irq    <= if_irq_q[rt_idx];
    end else if (issue) begin
      ring_q       <= gnt_idx;
      src_inv_q    <= inv_v_q[gnt_idx];
      tagf_q       <= inv_v_q[gnt_idx] ? inv_tag_full_q[gnt_idx] : 8'(lst_head[gnt_idx]);
      tag_ok_q     <= inv_v_q[gnt_idx] ? inv_ok_q[gnt_idx] : 1'b1;
      ridx_q       <= tail_q[gnt_idx];
      phase_q      <= phase_r_q[gnt_idx];
      slot_q       <= if_idx;
      ent_q        <= '0;
      ent_q.status <= 8'(IDN_ST_INVALID);
      ent_q.cls    <= inv_cls_q[gnt_idx];
      ent_q.irq    <= inv_irq_q[gnt_idx];
    end
    if (state_q == S_FORM) begin
      cpl_q          <= cpl;
      lane_q         <= (LANES > 1) ? LANE_W'(cpl_addr >> CPL_LSB) : '0;
      wr_req_o       <= '0;
      wr_req_o.addr  <= cpl_addr & ~CFG.AXI_AW'(BPB - 1);
      wr_req_o.beats <= IDN_MBEATS_W'(BEATS);
      wr_req_o.ctx   <= IDN_MCTX_W'(slot_q);
    end
  end

  always_comb begin
    wr_dat_o = '0;
    if (LANES > 1) begin
      wr_dat_o.data = CFG.AXI_DW'(cpl_q) << (32'(lane_q) * 128);
      wr_dat_o.strb = (CFG.AXI_DW / 8)'({CPL_B{1'b1}}) << (32'(lane_q) * CPL_B);
    end else begin
      wr_dat_o.data = CFG.AXI_DW'(cpl_q >> (32'(beat_q) * CFG.AXI_DW));
      wr_dat_o.strb = '1;
    end
    wr_dat_o.last = (beat_q == BEAT_W'(BEATS - 1));
  end

  // In-flight table: filled when the entry is formed, emptied by its write response.
  logic            rsp_take;
  logic [IF_W-1:0] rsp_slot;

  assign wr_rsp_ready_o = !err_valid_o;
  assign rsp_take       = wr_rsp_valid_i && wr_rsp_ready_o;
  assign rsp_slot       = wr_rsp_i.ctx[IF_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if_free_q  <= '1;
      if_retry_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NIF; i++) begin
        if (issue && !issue_rt && (if_idx == IF_W'(i))) begin
          if_free_q[i] <= 1'b0;
        end else if (rsp_take && !wr_rsp_i.err && (rsp_slot == IF_W'(i))) begin
          if_free_q[i] <= 1'b1;
        end
        if (rsp_take && wr_rsp_i.err && (rsp_slot == IF_W'(i))) begin
          if_retry_q[i] <= 1'b1;
        end else if (issue_rt && (rt_idx == IF_W'(i))) begin
          if_retry_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NIF; i++) begin
      if ((state_q == S_FORM) && (slot_q == IF_W'(i))) begin
        if_tag_q[i]    <= cpl_tag;
        if_tag_ok_q[i] <= tag_ok_q;
        if_ring_q[i]   <= ring_q;
        if_ridx_q[i]   <= ridx_q;
        if_cls_q[i]    <= ent.cls;
        if_irq_q[i]    <= ent.irq;
        if_err_q[i]    <= (ent.status != 8'(IDN_ST_OK));
        if_inv_q[i]    <= src_inv_q;
        if_phase_q[i]  <= phase_q;
      end
    end
  end

  // Write responses: free the tag; an error stops the ring instead of a completion event.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_o         <= 1'b0;
      free_tag_o     <= '0;
      cpl_ev_valid_o <= 1'b0;
      cpl_ev_o       <= '0;
      err_valid_o    <= 1'b0;
      err_tag_o      <= '0;
      err_ring_o     <= '0;
      err_ridx_o     <= '0;
      stop_q         <= '0;
    end else begin
      free_o         <= rsp_take && !wr_rsp_i.err && if_tag_ok_q[rsp_slot];
      free_tag_o     <= if_tag_q[rsp_slot];
      cpl_ev_valid_o <= rsp_take && !wr_rsp_i.err;
      cpl_ev_o.irq   <= if_irq_q[rsp_slot];
      cpl_ev_o.cls   <= 3'(if_cls_q[rsp_slot]);
      cpl_ev_o.err   <= if_err_q[rsp_slot];
      if (rsp_take && wr_rsp_i.err) begin
        err_valid_o <= 1'b1;
        err_tag_o   <= if_tag_q[rsp_slot];
        err_ring_o  <= if_ring_q[rsp_slot];
        err_ridx_o  <= if_ridx_q[rsp_slot];
      end else if (err_ready_i) begin
        err_valid_o <= 1'b0;
      end
      for (int unsigned r = 0; r < NCQ; r++) begin
        if (rsp_take && wr_rsp_i.err && (if_ring_q[rsp_slot] == 2'(r))) begin
          stop_q[r] <= 1'b1;
        end else if (ring_regs_i[r].cq_restart) begin
          stop_q[r] <= 1'b0;
        end
      end
    end
  end

  // The tag is marked when its entry is formed, before firmware can see the entry.
  assign cplw_o       = (state_q == S_FORM) && tag_ok_q;
  assign cplw_tag_o   = tagf_q;

  assign cq_tail_o    = tail_q;
  assign cq_stopped_o = stop_q;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_dat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_dat_valid_o && !wr_dat_ready_i |=> wr_dat_valid_o && $stable(
      wr_dat_o
  ));
  a_err_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_tag_o
  ) && $stable(
      err_ring_o
  ) && $stable(
      err_ridx_o
  ));
  a_inv_push_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_push_i |-> !inv_v_q[inv_ring_i]);
  a_rsp_slot_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i |-> !if_free_q[rsp_slot] && !if_retry_q[rsp_slot]);
  a_retry_slot_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (if_retry_q & if_free_q) == '0);
  a_one_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_take && wr_rsp_i.err |-> !err_valid_o);
  // A ring is never written when full (its head doorbell would be overtaken).
  a_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !full[gnt_idx]);
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
`endif

endmodule
