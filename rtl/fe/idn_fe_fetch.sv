// idn_fe_fetch: submission ring fetch with descriptor prefetch.
// Function: per submission ring a head index (next entry to fetch, advanced when a fetch
//   completes without error) and a prefetch buffer of PREFETCH descriptors in a two-port
//   RAM (one AXI word per RAM word, BPD = 512 / AXI_DW words per descriptor). A ring may
//   fetch when it is enabled, not stopped, fetch_en_i is high, it has entries, no fetch of
//   it is in flight and its buffer has room. Rings are picked by weighted round robin
//   (SQ_WEIGHT fetches per turn); a burst reads up to PREFETCH consecutive descriptors,
//   limited by the entries present, the free buffer space, the end of the ring and the
//   next 4 KiB boundary. An error beat stops the ring, discards the burst (the head stays
//   on its first entry) and raises an SQ fetch error event; sq_restart clears the stop.
//   The dispatch unit reads landed descriptors in ring order and pops them.
// Latency: ring eligible to read request 2 cycles (per-ring values are registered); the
//   head and landed count advance with the request's last beat; descriptor RAM read
//   data one cycle after dsc_rd_en_i.
// Handshakes: read request and data valid/ready; error event valid/ready (the data path
//   stalls while an event waits); dsc_pop_i only for a ring with landed descriptors.
module idn_fe_fetch #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               mem_req_t  = logic,
    parameter  type               mem_rdat_t = logic,
    localparam int unsigned       NSQ        = CFG.NUM_SQ,
    localparam int unsigned       RW         = idn_pkg::IDN_RIDX_W,
    localparam int unsigned       BPD        = 512 / CFG.AXI_DW,             // words per descriptor
    localparam int unsigned       WORD_W     = (BPD > 1) ? $clog2(BPD) : 1,
    localparam int unsigned       CNT_W      = $clog2(CFG.PREFETCH + 1)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Ring registers and status
    input  logic                                             fetch_en_i,
    input  idn_pkg::idn_ring_regs_t [       NSQ-1:0]         ring_regs_i,
    output logic                    [       NSQ-1:0][RW-1:0] sq_head_o,
    output logic                    [       NSQ-1:0]         sq_stopped_o,
    // AXI master read client
    output mem_req_t                                         rd_req_o,
    output logic                                             rd_req_valid_o,
    input  logic                                             rd_req_ready_i,
    input  mem_rdat_t                                        rd_dat_i,
    input  logic                                             rd_dat_valid_i,
    output logic                                             rd_dat_ready_o,
    // Dispatch side: landed descriptors, their ring index, RAM read and pop
    output logic                    [       NSQ-1:0]         dsc_avail_o,
    output logic                    [       NSQ-1:0][RW-1:0] dsc_idx_o,
    input  logic                                             dsc_rd_en_i,
    input  logic                    [           1:0]         dsc_rd_ring_i,
    input  logic                    [    WORD_W-1:0]         dsc_rd_word_i,
    output logic                    [CFG.AXI_DW-1:0]         dsc_rd_data_o,
    input  logic                                             dsc_pop_i,
    input  logic                    [           1:0]         dsc_pop_ring_i,
    // SQ fetch error event
    output logic                                             err_valid_o,
    input  logic                                             err_ready_i,
    output logic                    [           1:0]         err_ring_o,
    output logic                    [        RW-1:0]         err_ridx_o
);

  localparam int unsigned PF = CFG.PREFETCH;
  localparam int unsigned SLOT_W = (PF > 1) ? $clog2(PF) : 1;
  localparam int unsigned AW = CFG.AXI_AW;
  localparam int unsigned DESC_LSB = $clog2(idn_pkg::IDN_DESC_BYTES);  // 6
  localparam int unsigned PAGE_LSB = $clog2(idn_pkg::IDN_AXI_4K);  // 12
  localparam int unsigned DPP = idn_pkg::IDN_AXI_4K / idn_pkg::IDN_DESC_BYTES;  // 64
  localparam int unsigned RAM_D = NSQ * PF * BPD;
  localparam int unsigned RAM_AW = $clog2(RAM_D);
  localparam logic [CNT_W-1:0] PF_CNT = CNT_W'(PF);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_fe_fetch: illegal configuration");
  end
  if ((PF < 1) || ((PF & (PF - 1)) != 0) || (PF > DPP)) begin : g_check_pf
    $fatal(1, "idn_fe_fetch: PREFETCH must be a power of two up to 64");
  end
  if ((CFG.AXI_DW > 512) || (NSQ != 4)) begin : g_check_dw
    $fatal(1, "idn_fe_fetch: needs AXI_DW <= 512, 4 rings");
  end
  if (idn_pkg::IDN_MCTX_W < 2 + SLOT_W) begin : g_check_ctx
    $fatal(1, "idn_fe_fetch: context too narrow");
  end

  // ---------------------------------------------------------------------------------------
  // Per-ring state
  // ---------------------------------------------------------------------------------------
  logic [NSQ-1:0][    RW-1:0] head_q;
  logic [NSQ-1:0]             stopped_q;
  logic [NSQ-1:0]             infl_q;  // a fetch of the ring is in flight
  logic [NSQ-1:0]             settle_q;  // per-ring values being recomputed
  logic [NSQ-1:0][ CNT_W-1:0] infl_n_q;  // descriptors of the fetch in flight
  logic [NSQ-1:0]             ferr_q;  // an error beat of the fetch in flight was seen
  logic [NSQ-1:0][ CNT_W-1:0] held_q;  // buffer entries reserved or landed
  logic [NSQ-1:0][ CNT_W-1:0] landed_q;  // landed, not yet dispatched
  logic [NSQ-1:0][SLOT_W-1:0] wslot_q;  // next slot to reserve
  logic [NSQ-1:0][SLOT_W-1:0] rslot_q;  // next slot to dispatch

  // Registered per-ring fetch parameters (recomputed every cycle from the registers)
  logic [NSQ-1:0][    AW-1:0] faddr_q;  // base + 64 * head
  logic [NSQ-1:0][ CNT_W-1:0] favail_q;  // entries present, at most PREFETCH
  logic [NSQ-1:0][ CNT_W-1:0] fend_q;  // entries to the end of the ring, at most PREFETCH
  logic [NSQ-1:0]             fen_q;  // ring enabled

  // Fetch selection
  logic [NSQ-1:0]             elig;
  logic [NSQ-1:0][ CNT_W-1:0] burst;
  logic [NSQ-1:0]             gnt;
  logic [    1:0]             gnt_idx;
  logic                       req_free;
  logic                       fetch;
  logic [NSQ-1:0][       7:0] weight;

  function automatic logic [CNT_W-1:0] clamp(logic [RW:0] v);
    return (v > (RW + 1)'(PF)) ? PF_CNT : CNT_W'(v);
  endfunction

  function automatic logic [RW:0] ring_mask(logic [4:0] size);
    return ((RW + 1)'(1) << size) - (RW + 1)'(1);
  endfunction

  logic [NSQ-1:0][  RW:0] rmask;  // ring size - 1
  logic [NSQ-1:0][RW-1:0] head_commit;  // head after the fetch in flight

  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      rmask[r]       = ring_mask(ring_regs_i[r].sq_size);
      head_commit[r] = RW'(((RW + 1)'(head_q[r]) + (RW + 1)'(infl_n_q[r])) & rmask[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faddr_q  <= '0;
      favail_q <= '0;
      fend_q   <= '0;
      fen_q    <= '0;
    end else begin
      for (int unsigned r = 0; r < NSQ; r++) begin
        faddr_q[r] <= ring_regs_i[r].sq_base + (AW'(head_q[r]) << DESC_LSB);
        favail_q[r] <= clamp(((RW + 1)'(ring_regs_i[r].sq_tail) - (RW + 1)'(head_q[r])) & rmask[r]);
        fend_q[r] <= clamp(rmask[r] + (RW + 1)'(1) - (RW + 1)'(head_q[r]));
        fen_q[r]    <= (ring_regs_i[r].sq_size != '0) &&
            (ring_regs_i[r].sq_size <= 5'(idn_pkg::IDN_RIDX_W));
      end
    end
  end

  // Burst size per ring from the registered values: entries, end of ring, 4 KiB, space.
  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      logic [CNT_W-1:0] to_4k;
      logic [CNT_W-1:0] space;
      logic [$clog2(DPP+1)-1:0] d4k;
      d4k      = ($clog2(DPP + 1))'(DPP) - ($clog2(DPP + 1))'(faddr_q[r][PAGE_LSB-1:DESC_LSB]);
      to_4k    = (d4k > ($clog2(DPP + 1))'(PF)) ? PF_CNT : CNT_W'(d4k);
      space    = PF_CNT - held_q[r];
      burst[r] = favail_q[r];
      if (fend_q[r] < burst[r]) burst[r] = fend_q[r];
      if (to_4k < burst[r]) burst[r] = to_4k;
      if (space < burst[r]) burst[r] = space;
      elig[r]   = fetch_en_i && fen_q[r] && !stopped_q[r] && !infl_q[r] && !settle_q[r] &&
          (burst[r] != '0);
      weight[r] = ring_regs_i[r].sq_weight;
    end
  end

  assign req_free = !rd_req_valid_o || rd_req_ready_i;

  idn_wrr_arb #(
      .N       (NSQ),
      .WEIGHT_W(8)
  ) u_wrr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (elig & {NSQ{req_free}}),
      .weight_i (weight),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (fetch),
      .lock_i   (1'b0),
      .cancel_i (1'b0)
  );

  assign fetch = (gnt != '0);

  // Read request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
    end else if (req_free) begin
      rd_req_valid_o <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      rd_req_o       <= '0;
      rd_req_o.addr  <= faddr_q[gnt_idx];
      rd_req_o.beats <= idn_pkg::IDN_MBEATS_W'(burst[gnt_idx]) * idn_pkg::IDN_MBEATS_W'(BPD);
      rd_req_o.ctx   <= idn_pkg::IDN_MCTX_W'({wslot_q[gnt_idx], gnt_idx});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read data: written into the ring's reserved slots; the last beat ends the fetch.
  // ---------------------------------------------------------------------------------------
  logic [       1:0] d_ring;
  logic [SLOT_W-1:0] d_slot;
  logic [WORD_W-1:0] d_word;
  logic              d_take;
  logic              d_end;  // last beat of a fetch
  logic              d_bad;  // the fetch ends with an error
  logic [RAM_AW-1:0] wr_addr;
  logic [RAM_AW-1:0] rd_addr;

  assign rd_dat_ready_o = !err_valid_o;
  assign d_take = rd_dat_valid_i && rd_dat_ready_o;
  assign d_ring = rd_dat_i.ctx[1:0];
  assign d_slot = rd_dat_i.ctx[2+:SLOT_W] + SLOT_W'(rd_dat_i.beat >> $clog2(BPD));
  assign d_word = (BPD > 1) ? WORD_W'(rd_dat_i.beat) : '0;
  assign d_end = d_take && rd_dat_i.last;
  assign d_bad = d_end && (ferr_q[d_ring] || rd_dat_i.err);

  assign wr_addr = RAM_AW'(d_ring) * RAM_AW'(PF * BPD) + RAM_AW'(d_slot) * RAM_AW'(BPD) +
      RAM_AW'(d_word);
  assign rd_addr = RAM_AW'(dsc_rd_ring_i) * RAM_AW'(PF * BPD) +
      RAM_AW'(rslot_q[dsc_rd_ring_i]) * RAM_AW'(BPD) + RAM_AW'(dsc_rd_word_i);

  idn_ram_tp #(
      .WIDTH(CFG.AXI_DW),
      .DEPTH(RAM_D)
  ) u_dsc_ram (
      .clk_i    (clk_i),
      .wr_en_i  (d_take),
      .wr_addr_i(wr_addr),
      .wr_data_i(rd_dat_i.data),
      .rd_en_i  (dsc_rd_en_i),
      .rd_addr_i(rd_addr),
      .rd_data_o(dsc_rd_data_o)
  );

  // ---------------------------------------------------------------------------------------
  // Ring state updates
  // ---------------------------------------------------------------------------------------
  logic [NSQ-1:0]            ev_fetch;  // a fetch of the ring is issued
  logic [NSQ-1:0]            ev_end;  // the ring's fetch ends (last beat)
  logic [NSQ-1:0]            ev_pop;  // dispatch takes the ring's next descriptor
  logic [NSQ-1:0]            ev_err;  // an error beat of the ring's fetch
  logic [NSQ-1:0][CNT_W-1:0] held_next;
  logic [NSQ-1:0][CNT_W-1:0] landed_next;

  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      ev_fetch[r] = fetch && (gnt_idx == 2'(r));
      ev_end[r] = d_end && (d_ring == 2'(r));
      ev_pop[r] = dsc_pop_i && (dsc_pop_ring_i == 2'(r));
      ev_err[r] = d_take && (d_ring == 2'(r)) && rd_dat_i.err;
      held_next[r]   = held_q[r] + (ev_fetch[r] ? burst[r] : '0) -
          ((ev_end[r] && d_bad) ? infl_n_q[r] : '0) - CNT_W'(ev_pop[r]);
      landed_next[r] = landed_q[r] + ((ev_end[r] && !d_bad) ? infl_n_q[r] : '0) - CNT_W'(ev_pop[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      stopped_q <= '0;
      infl_q    <= '0;
      settle_q  <= '0;
      infl_n_q  <= '0;
      ferr_q    <= '0;
      held_q    <= '0;
      landed_q  <= '0;
      wslot_q   <= '0;
      rslot_q   <= '0;
    end else begin
      for (int unsigned r = 0; r < NSQ; r++) begin
        settle_q[r] <= ev_end[r] || ev_fetch[r];
        held_q[r]   <= held_next[r];
        landed_q[r] <= landed_next[r];
        if (ev_fetch[r]) begin
          infl_q[r]   <= 1'b1;
          infl_n_q[r] <= burst[r];
          ferr_q[r]   <= 1'b0;
          wslot_q[r]  <= wslot_q[r] + SLOT_W'(burst[r]);
        end else if (ev_end[r]) begin
          infl_q[r] <= 1'b0;
          if (d_bad) begin
            wslot_q[r] <= wslot_q[r] - SLOT_W'(infl_n_q[r]);
          end else begin
            head_q[r] <= head_commit[r];
          end
        end else if (ev_err[r]) begin
          ferr_q[r] <= 1'b1;
        end
        if (ev_pop[r]) begin
          rslot_q[r] <= rslot_q[r] + SLOT_W'(1);
        end
        if (ev_end[r] && d_bad) begin
          stopped_q[r] <= 1'b1;
        end else if (ring_regs_i[r].sq_restart) begin
          stopped_q[r] <= 1'b0;
        end
        // A disabled ring with nothing in flight starts again at entry 0.
        if ((ring_regs_i[r].sq_size == '0) && !infl_q[r]) begin
          head_q[r] <= '0;
        end
      end
    end
  end

  // SQ fetch error event: held until the error arbiter takes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_ring_o  <= '0;
      err_ridx_o  <= '0;
    end else if (d_bad) begin
      err_valid_o <= 1'b1;
      err_ring_o  <= d_ring;
      err_ridx_o  <= head_q[d_ring];
    end else if (err_ready_i) begin
      err_valid_o <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      dsc_avail_o[r] = (landed_q[r] != '0);
      // Ring index of the next descriptor to dispatch: the head less the landed entries.
      dsc_idx_o[r]   = RW'(((RW + 1)'(head_q[r]) - (RW + 1)'(landed_q[r])) & rmask[r]);
    end
  end

  assign sq_head_o    = head_q;
  assign sq_stopped_o = stopped_q;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_err_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_ring_o
  ) && $stable(
      err_ridx_o
  ));
  // Read data only for a ring with a fetch in flight; a new error waits for the last one.
  a_dat_for_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_take |-> infl_q[d_ring]);
  a_one_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_bad |-> !err_valid_o);
  // A burst never crosses 4 KiB and never wraps the ring.
  a_burst_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch |-> 32'(faddr_q[gnt_idx][PAGE_LSB-1:0]) + 32'(burst[gnt_idx]) * 64 <= 4096);
  for (genvar r = 0; r < NSQ; r++) begin : g_chk
    a_held_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[r] <= PF_CNT);
    a_landed_le_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) landed_q[r] <= held_q[r]);
    a_pop_landed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dsc_pop_i && (dsc_pop_ring_i == 2'(r)) |-> landed_q[r] != '0);
  end
`endif

endmodule
