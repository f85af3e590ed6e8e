// idn_seq_walk: sector walker of the channel sequencer.
// Function: for one read data output or one program data input, steps through the sector
//   positions of each selected plane (plane 0 first), one position per cycle, accumulating
//   the column (position * A(t), by repeated addition), and walks the operation's slot
//   chain through the next-slot lookup port (head slot first, one lookup in flight, two
//   slots prefetched). Reads: one descriptor per selected sector to the bus engine (with
//   run and plane starts). Programs: one descriptor per selected sector to the PHY
//   adapter's transmit path, the first sector after a hole marked for a change write
//   column to its column (with that opcode entry disabled: one descriptor per position
//   from the first to the last selected sector, unselected positions as FFh fills), and
//   each selected slot into the channel's free queue (released after the plane's confirm
//   command). A free-only walk (fonly_i, a program whose data input never ran) walks the
//   chain and pushes each slot into the free queue, marked for release at once, and emits
//   no descriptor.
// Latency: first descriptor 1 + (first selected position) cycles after start_i.
// Handshakes: start_i only while busy_o is low; descriptors, lookups and free pushes
//   valid/ready; lookup responses in order, no back-pressure (room is reserved).
module idn_seq_walk #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter int unsigned       CH  = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Start of a walk
    input  logic                        start_i,
    input  logic                        prog_i,
    input  logic                        fonly_i,          // free-only walk of a program
    input  idn_chan_pkg::idn_chan_op_t  cop_i,
    input  logic                        scr_en_i,
    input  logic                        wcol_en_i,        // change write column entry enabled
    output logic                        busy_o,
    // Read sector descriptors (to the bus engine)
    output idn_chan_pkg::idn_chan_wd_t  wd_o,
    output logic                        wd_valid_o,
    input  logic                        wd_ready_i,
    // Program sector descriptors (to the PHY adapter)
    output idn_chan_pkg::idn_chan_txd_t txd_o,
    output logic                        txd_valid_o,
    input  logic                        txd_ready_i,
    // Next-slot lookup
    output idn_pkg::idn_slot_t          nxt_slot_o,
    output logic                        nxt_valid_o,
    input  logic                        nxt_ready_i,
    input  idn_pkg::idn_slot_t          nxt_rsp_i,
    input  logic                        nxt_rsp_valid_i,
    // Program slots into the free queue
    output idn_pkg::idn_slot_t          fpush_slot_o,
    output logic                        fpush_valid_o,
    input  logic                        fpush_ready_i,
    output logic                        fpush_rel_o       // slot released at once
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned POS_W = (SPP > 1) ? $clog2(SPP) : 1;
  localparam int unsigned SLOTQ_DEPTH = 2;

  if (SPP > IDN_SPP_MAX) begin : g_check_spp
    $fatal(1, "idn_seq_walk: sectors per plane exceed the sector mask");
  end

  // ---------------------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------------------
  logic                         act_q;
  logic                         fo_q;  // free-only walk: slots go straight to the free queue
  logic                         prog_q;
  idn_chan_op_t                 cop_q;
  logic                         scr_q;
  logic                         wcol_q;  // holes skipped by change write column
  logic                         hole_before;  // the position follows an unselected one
  logic                         plane_q;
  logic         [    POS_W-1:0] pos_q;
  logic         [ CH_COL_W-1:0] col_q;
  logic                         pl_first_q;  // nothing emitted yet in this plane
  logic         [IDN_DIE_W-1:0] gdie;
  logic         [      SPP-1:0] pmask;
  logic         [    POS_W-1:0] pfirst;
  logic         [    POS_W-1:0] plast;
  logic                         sel;
  logic                         emit;
  logic                         last_pos;
  logic                         last_plane;
  logic                         can;
  idn_sect_t                    sect;
  logic                         slot_avail;
  idn_slot_t                    slot_head;
  logic                         slot_pop;
  logic                         fo_head_done;  // free-only: the head slot's lookup is done

  assign gdie  = IDN_DIE_W'(CH * CFG.DIES_PER_CH) + IDN_DIE_W'(cop_q.op.ldie);
  assign pmask = cop_q.op.sect_mask[IDN_SPP_MAX*plane_q+:SPP];

  // First and last selected position of the plane (priority encoders).
  always_comb begin
    pfirst = '0;
    plast  = '0;
    for (int i = SPP - 1; i >= 0; i--) begin
      if (pmask[i]) pfirst = POS_W'(i);
    end
    for (int i = 0; i < SPP; i++) begin
      if (pmask[i]) plast = POS_W'(i);
    end
  end

  assign sel         = pmask[pos_q];
  assign emit        = (prog_q && !wcol_q) ? (pos_q >= pfirst) : sel;
  assign hole_before = (pos_q != '0) && !pmask[pos_q-POS_W'(1)];
  assign last_pos    = (pos_q == plast) || (pmask == '0);
  assign last_plane  = plane_q || !cop_q.op.plane_mask[1];
  assign sect        = plane_q ? idn_sect_t'(SPP) + idn_sect_t'(pos_q) : idn_sect_t'(pos_q);

  // A position advances when its descriptor (if any) is taken.
  always_comb begin
    if (!act_q) begin
      can = 1'b0;
    end else if (!emit || (pmask == '0)) begin
      can = 1'b1;
    end else if (prog_q) begin
      can = txd_ready_i && (!sel || (slot_avail && fpush_ready_i));
    end else begin
      can = wd_ready_i && slot_avail;
    end
  end

  assign slot_pop = fo_q ? (slot_avail && fo_head_done && fpush_ready_i) : (can && emit && sel);

  always_comb begin
    wd_o             = '0;
    wd_o.rxd.slot    = slot_head;
    wd_o.rxd.tag     = cop_q.op.tag[plane_q];
    wd_o.rxd.sect    = sect;
    wd_o.rxd.t       = cop_q.op.t;
    wd_o.rxd.atag    = idn_make_atag(gdie, cop_q.op.block, cop_q.op.page, sect);
    wd_o.rxd.seed    = idn_scr_seed(gdie, cop_q.op.block, cop_q.op.page, sect);
    wd_o.rxd.scr     = scr_q && !cop_q.op.raw;
    wd_o.rxd.raw     = cop_q.op.raw;
    wd_o.plane       = plane_q;
    wd_o.plane_first = pl_first_q;
    wd_o.run_first   = pl_first_q || hole_before;
    wd_o.col         = col_q;
  end

  assign wd_valid_o = act_q && !prog_q && sel && slot_avail;

  // A fill position reads no slot: its descriptor carries slot 0, not the head of the slot
  // queue, which may still change (a lookup response arriving) while the descriptor waits.
  always_comb begin
    txd_o        = '0;
    txd_o.fill   = !sel;
    txd_o.jump   = wcol_q && !pl_first_q && hole_before;
    txd_o.col    = col_q;
    txd_o.slot   = sel ? slot_head : '0;
    txd_o.seed   = idn_scr_seed(gdie, cop_q.op.block, cop_q.op.page, sect);
    txd_o.scr    = scr_q && !cop_q.op.raw;
    txd_o.nbytes = cop_q.area;
    txd_o.last   = last_pos;
  end

  assign txd_valid_o   = act_q && prog_q && emit && (pmask != '0) &&
      (!sel || (slot_avail && fpush_ready_i));
  assign fpush_valid_o = fo_q ? (slot_avail && fo_head_done) :
      (act_q && prog_q && emit && sel && slot_avail && txd_ready_i);
  assign fpush_slot_o = slot_head;
  assign fpush_rel_o = fo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
      fo_q  <= 1'b0;
    end else if (start_i) begin
      act_q <= !fonly_i;
      fo_q  <= fonly_i;
    end else if (can && last_pos && last_plane) begin
      act_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      prog_q     <= prog_i;
      cop_q      <= cop_i;
      scr_q      <= scr_en_i;
      wcol_q     <= wcol_en_i;
      plane_q    <= !cop_i.op.plane_mask[0];
      pos_q      <= '0;
      col_q      <= '0;
      pl_first_q <= 1'b1;
    end else if (can) begin
      if (last_pos) begin
        plane_q    <= 1'b1;
        pos_q      <= '0;
        col_q      <= '0;
        pl_first_q <= 1'b1;
      end else begin
        pos_q      <= pos_q + POS_W'(1);
        col_q      <= col_q + CH_COL_W'(cop_q.area);
        pl_first_q <= pl_first_q && !(emit && sel);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slot chain: head slot first, then one lookup at a time of the last slot known.
  // ---------------------------------------------------------------------------------------
  logic      [IDN_SMASK_W-1:0] selmask;
  logic      [   IDN_SECT_W:0] nsel;
  logic      [   IDN_SECT_W:0] nsel1;
  logic                        two_chain;
  logic      [   IDN_SECT_W:0] lk_rem_q;
  logic                        lk_pend_q;
  idn_slot_t                   lk_slot_q;
  logic                        h1_pend_q;  // plane 1's chain head still to queue
  idn_slot_t                   h1_slot_q;
  logic      [   IDN_SECT_W:0] h1_rem_q;  // lookups of plane 1's chain
  logic                        h1_push;
  logic                        sq_push;
  idn_slot_t                   sq_in;
  logic                        sq_in_ready;
  logic      [            1:0] sq_cnt;

  // Selected sectors of the planes in use (one popcount at the start of a walk).
  assign selmask = cop_i.op.sect_mask &
      {{IDN_SPP_MAX{cop_i.op.plane_mask[1]}}, {IDN_SPP_MAX{cop_i.op.plane_mask[0]}}};

  assign nsel = idn_chan_popcnt32(selmask);
  assign nsel1 = idn_chan_popcnt32({selmask[IDN_SMASK_W-1:IDN_SPP_MAX], 16'h0000});

  // A two-plane program merged from two commands (two tags) has one chain per plane; plane
  // 1's chain starts at head_slot_p1.
  assign two_chain = prog_i && (&cop_i.op.plane_mask) && (cop_i.op.tag[0] != cop_i.op.tag[1]);

  // A free-only walk frees the head slot only once its next-slot lookup has been answered
  // (the slot after it is queued) or it needs none: a freed slot may be reserved and linked
  // again at once, and its lookup must not see the new link.
  assign fo_head_done = (sq_cnt == 2'(SLOTQ_DEPTH)) || ((lk_rem_q == '0) && !lk_pend_q);

  assign nxt_valid_o = (lk_rem_q != '0) && !lk_pend_q && (sq_cnt != 2'(SLOTQ_DEPTH));
  assign nxt_slot_o = lk_slot_q;
  // Plane 1's head follows the last slot of plane 0's chain.
  assign h1_push = h1_pend_q && (lk_rem_q == '0) && !lk_pend_q && !start_i &&
      (sq_cnt != 2'(SLOTQ_DEPTH)) && !nxt_rsp_valid_i;
  assign sq_push = (start_i && (nsel != '0)) || nxt_rsp_valid_i || h1_push;
  assign sq_in = start_i ? cop_i.op.head_slot : (h1_push ? h1_slot_q : nxt_rsp_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_rem_q  <= '0;
      lk_pend_q <= 1'b0;
      h1_pend_q <= 1'b0;
    end else begin
      if (start_i) begin
        if (two_chain) begin
          lk_rem_q <= (nsel - nsel1) - (IDN_SECT_W + 1)'(1);
        end else begin
          lk_rem_q <= (nsel == '0) ? '0 : nsel - (IDN_SECT_W + 1)'(1);
        end
        h1_pend_q <= two_chain;
      end else if (h1_push) begin
        lk_rem_q  <= h1_rem_q;
        h1_pend_q <= 1'b0;
      end else if (nxt_valid_o && nxt_ready_i) begin
        lk_rem_q <= lk_rem_q - (IDN_SECT_W + 1)'(1);
      end
      if (nxt_valid_o && nxt_ready_i) begin
        lk_pend_q <= 1'b1;
      end else if (nxt_rsp_valid_i) begin
        lk_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_push) begin
      lk_slot_q <= sq_in;
    end
    if (start_i) begin
      h1_slot_q <= cop_i.op.head_slot_p1;
      h1_rem_q  <= nsel1 - (IDN_SECT_W + 1)'(1);
    end
  end

  idn_fifo #(
      .T    (idn_slot_t),
      .DEPTH(SLOTQ_DEPTH)
  ) u_slotq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sq_push),
      .in_ready_o (sq_in_ready),
      .in_data_i  (sq_in),
      .out_valid_o(slot_avail),
      .out_ready_i(slot_pop),
      .out_data_o (slot_head),
      .count_o    (sq_cnt)
  );

  assign busy_o = act_q || lk_pend_q || (lk_rem_q != '0) || h1_pend_q || (fo_q && slot_avail);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  a_slotq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_push |-> sq_in_ready);
  a_fonly_prog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && fonly_i |-> prog_i);
  a_two_chain_planes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && two_chain |-> (nsel1 != '0) && (nsel1 != nsel));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nxt_rsp_valid_i |-> lk_pend_q);
  a_nxt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_valid_o && !nxt_ready_i |=> nxt_valid_o && $stable(
      nxt_slot_o
  ));
  a_wd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wd_valid_o && !wd_ready_i |=> wd_valid_o && $stable(
      wd_o
  ));
  a_txd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    txd_valid_o && !txd_ready_i |=> txd_valid_o && $stable(
      txd_o
  ));
`endif

endmodule
