// idn_dma_prog_sec: sector entries of the DMA program path (read data into slots, encode jobs).
// Function: NSEC sector entries, each taken by the issuer for one sector (slot, program entry,
//   dense sector index; its last word and strobes go to a RAM word of the entry). A returned
//   read beat names its entry and the slot word of its request's first beat in the context;
//   it is registered while the entry's RAM word is read, then goes to word
//   context word + beat index of the entry's slot through a three-entry FIFO into the buffer
//   write port, so data of different requests may return in any order (no reorder buffer).
//   Bytes of a raw area's last word beyond A(t) are cleared. An entry counts words requested
//   and written; when all are written and its issue ended, the sector is complete (one per
//   cycle, lowest entry first): a raw sector, a sector cut short by an error and a sector of a
//   program in error are done at once (done_o), any other waits for the encode job register
//   (idn_enc_job_t, atag from the program entry) and is freed when loaded into it. A sector
//   of a re-encode entry (reenc: its slot holds corrected data) requests no word and is
//   complete at its start; once its program is in error (abort) it is done without a job,
//   also when it already waits for the encode job register.
// Latency: read beat to buffer write request 2 cycles; last word written to encode job 3.
// Handshakes: rd_dat, bufw_req and enc_job valid/ready; issuer inputs are pulses.
module idn_dma_prog_sec #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               mem_rdat_t = logic,
    parameter  type               buf_req_t  = logic,
    parameter  int unsigned       NPROG      = 4,
    parameter  int unsigned       NSEC       = 8,
    localparam int unsigned       PW         = $clog2(NPROG),
    localparam int unsigned       SW_        = $clog2(NSEC),
    localparam int unsigned       WB         = CFG.AXI_DW / 8,
    localparam int unsigned       WW         = idn_pkg::IDN_BWORD_W
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Program entries (contents and error flags)
    input  idn_pkg::idn_prog_fetch_t [NPROG-1:0] p_fetch_i,
    input  logic                     [NPROG-1:0] p_err_i,
    // Issuer
    output logic                     [  SW_-1:0] s_alloc_o,         // free entry, lowest first
    output logic                                 s_alloc_none_o,
    input  logic                                 sect_start_i,      // s_alloc_o taken
    input  logic                     [   PW-1:0] prog_i,            // with sect_start_i
    input  idn_pkg::idn_slot_t                   slot_i,            // with sect_start_i
    input  idn_pkg::idn_sect_t                   sect_i,            // with sect_start_i
    input  logic                     [   WW-1:0] last_word_i,       // with sect_start_i
    input  logic                     [   WB-1:0] tail_i,            // with sect_start_i
    input  logic                     [  SW_-1:0] sidx_i,            // entry being issued
    input  logic                                 piece_fire_i,
    input  logic                     [   WW-1:0] piece_beats_i,     // with piece_fire_i
    input  logic                                 last_piece_i,      // with piece_fire_i
    input  logic                                 seg_stop_i,        // sector cut by an error
    // AXI master read data
    input  mem_rdat_t                            rd_dat_i,
    input  logic                                 rd_dat_valid_i,
    output logic                                 rd_dat_ready_o,
    // Buffer write port
    output buf_req_t                             bufw_req_o,
    output logic                                 bufw_req_valid_o,
    input  logic                                 bufw_req_ready_i,
    // Encode jobs
    output idn_pkg::idn_enc_job_t                enc_job_o,
    output logic                                 enc_job_valid_o,
    input  logic                                 enc_job_ready_i,
    // To the program entries
    output logic                     [NPROG-1:0] done_o,            // a sector done without a job
    output logic                                 beat_err_o,        // a written beat had err
    output logic                     [   PW-1:0] beat_err_prog_o    // with beat_err_o
);

  import idn_pkg::*;

  typedef logic [WW-1:0] word_t;
  typedef logic [PW-1:0] pidx_t;
  typedef logic [SW_-1:0] sidx_t;
  typedef logic [CFG.AXI_DW-1:0] data_t;
  typedef logic [WB-1:0] bmask_t;

  // A read beat's last flag is implied by the word count.
  logic unused_rd_last;
  assign unused_rd_last = rd_dat_i.last;

  logic      [NSEC-1:0] s_busy_q;
  logic      [NSEC-1:0] s_issue_end_q;
  logic      [NSEC-1:0] s_landed_q;  // complete, waiting for the encode job register
  idn_slot_t [NSEC-1:0] s_slot_q;
  pidx_t     [NSEC-1:0] s_prog_q;
  idn_sect_t [NSEC-1:0] s_sect_q;
  word_t     [NSEC-1:0] s_req_w_q;
  word_t     [NSEC-1:0] s_land_w_q;
  logic      [NSEC-1:0] s_full_q;  // every word of the sector was requested
  logic      [NSEC-1:0] s_err_q;
  logic      [NSEC-1:0] s_reenc_q;  // sector of a re-encode entry

  idn_lzc #(
      .WIDTH(NSEC)
  ) u_s_alloc (
      .in_i   (~s_busy_q),
      .cnt_o  (s_alloc_o),
      .empty_o(s_alloc_none_o)
  );

  // ---------------------------------------------------------------------------------------
  // Landing: a read beat is registered while the last word and strobes of its sector entry
  // are read from a RAM (one word per entry, written when the issuer takes the entry), then
  // goes through a three-entry FIFO into the buffer write port.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    word_t  last_w;
    bmask_t tail;
  } shape_t;

  typedef struct packed {
    sidx_t sidx;
    word_t word;
    logic  err;
    data_t data;
  } beat_t;

  typedef struct packed {
    idn_slot_t slot;
    word_t     word;
    sidx_t     sidx;
    logic      err;
    data_t     data;
  } land_t;

  localparam int unsigned LAND_DEPTH = 3;

  logic                              rd_fire;
  beat_t                             beat_d;
  beat_t                             beat_q;
  logic                              beat_v_q;
  shape_t                            shape_wr;
  shape_t                            shape_rd;
  land_t                             land_in;
  land_t                             land_out;
  logic                              land_valid;
  logic                              land_fire;
  logic                              unused_land_ready;
  logic   [$clog2(LAND_DEPTH+1)-1:0] land_count;
  data_t                             beat_mask;

  assign shape_wr.last_w = last_word_i;
  assign shape_wr.tail   = tail_i;

  // The entry written is free and the entry read has a request outstanding: never the same
  // word in one cycle.
  idn_ram_tp #(
      .WIDTH($bits(shape_t)),
      .DEPTH(NSEC)
  ) u_shape (
      .clk_i    (clk_i),
      .wr_en_i  (sect_start_i),
      .wr_addr_i(s_alloc_o),
      .wr_data_i(shape_wr),
      .rd_en_i  (rd_fire),
      .rd_addr_i(beat_d.sidx),
      .rd_data_o(shape_rd)
  );

  // A beat is taken only while the FIFO has room for it and for the beat in the register,
  // so the register never waits.
  assign rd_dat_ready_o = (32'(land_count) + 32'(beat_v_q)) < LAND_DEPTH;
  assign rd_fire        = rd_dat_valid_i && rd_dat_ready_o;

  assign beat_d.sidx    = sidx_t'(rd_dat_i.ctx[WW+:SW_]);
  assign beat_d.word    = word_t'(rd_dat_i.ctx[WW-1:0]) + word_t'(rd_dat_i.beat);
  assign beat_d.err     = rd_dat_i.err;
  assign beat_d.data    = rd_dat_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_v_q <= 1'b0;
    end else begin
      beat_v_q <= rd_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      beat_q <= beat_d;
    end
  end

  // The last word of a raw area is padded with zero bytes.
  always_comb begin
    land_in.slot = s_slot_q[beat_q.sidx];
    land_in.word = beat_q.word;
    land_in.sidx = beat_q.sidx;
    land_in.err  = beat_q.err;
    beat_mask    = '1;
    if (beat_q.word == shape_rd.last_w) begin
      for (int b = 0; b < WB; b++) begin
        beat_mask[8*b+:8] = {8{shape_rd.tail[b]}};
      end
    end
    land_in.data = beat_q.data & beat_mask;
  end

  idn_fifo #(
      .T    (land_t),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_v_q),
      .in_ready_o (unused_land_ready),
      .in_data_i  (land_in),
      .out_valid_o(land_valid),
      .out_ready_i(bufw_req_ready_i),
      .out_data_o (land_out),
      .count_o    (land_count)
  );

  assign bufw_req_valid_o = land_valid;
  assign bufw_req_o.we    = 1'b1;
  assign bufw_req_o.slot  = land_out.slot;
  assign bufw_req_o.word  = land_out.word;
  assign bufw_req_o.wdata = land_out.data;
  assign land_fire        = land_valid && bufw_req_ready_i;

  assign beat_err_o       = land_fire && land_out.err;
  assign beat_err_prog_o  = s_prog_q[land_out.sidx];

  // ---------------------------------------------------------------------------------------
  // Sector completion: one per cycle, lowest entry first
  // ---------------------------------------------------------------------------------------
  logic  [NSEC-1:0] s_cmpl;
  logic  [NSEC-1:0] s_nojob;
  logic  [NSEC-1:0] s_drop;  // re-encode sector waiting for its job, its program in error
  sidx_t            cmpl_idx;
  logic             cmpl_none;
  logic             cmpl_nojob;
  pidx_t            cmpl_prog;

  always_comb begin
    for (int i = 0; i < NSEC; i++) begin
      s_drop[i] = s_busy_q[i] && s_landed_q[i] && s_reenc_q[i] && p_err_i[s_prog_q[i]];
      s_cmpl[i] = (s_busy_q[i] && s_issue_end_q[i] && !s_landed_q[i]
                   && (s_req_w_q[i] == s_land_w_q[i])) || s_drop[i];
      // Discarded (error beat, cut short, program in error) or raw: no encode job. Formed
      // per entry beside the completion pick, not after it.
      s_nojob[i] = s_err_q[i] || !s_full_q[i] || p_err_i[s_prog_q[i]] || p_fetch_i[s_prog_q[i]].raw;
    end
  end

  idn_lzc #(
      .WIDTH(NSEC)
  ) u_cmpl (
      .in_i   (s_cmpl),
      .cnt_o  (cmpl_idx),
      .empty_o(cmpl_none)
  );

  assign cmpl_prog  = s_prog_q[cmpl_idx];
  assign cmpl_nojob = s_nojob[cmpl_idx];

  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      done_o[p] = !cmpl_none && cmpl_nojob && (cmpl_prog == pidx_t'(p));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Encode job register, loaded from the lowest landed sector
  // ---------------------------------------------------------------------------------------
  sidx_t        enc_idx;
  logic         enc_none;
  logic         enc_v_q;
  logic         enc_load;
  idn_enc_job_t enc_q;
  pidx_t        enc_prog;

  idn_lzc #(
      .WIDTH(NSEC)
  ) u_enc_pick (
      .in_i   (s_busy_q & s_landed_q & ~s_drop),
      .cnt_o  (enc_idx),
      .empty_o(enc_none)
  );

  assign enc_load = !enc_none && (!enc_v_q || enc_job_ready_i);
  assign enc_prog = s_prog_q[enc_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_v_q <= 1'b0;
    end else if (enc_load) begin
      enc_v_q <= 1'b1;
    end else if (enc_job_ready_i) begin
      enc_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enc_load) begin
      enc_q.slot <= s_slot_q[enc_idx];
      enc_q.tag <= p_fetch_i[enc_prog].tag;
      enc_q.sect <= s_sect_q[enc_idx];
      enc_q.t <= p_fetch_i[enc_prog].t;
      enc_q.atag <= idn_make_atag(
          p_fetch_i[enc_prog].die,
          p_fetch_i[enc_prog].block,
          p_fetch_i[enc_prog].page,
          s_sect_q[enc_idx]
      );
    end
  end

  assign enc_job_o       = enc_q;
  assign enc_job_valid_o = enc_v_q;

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_busy_q      <= '0;
      s_issue_end_q <= '0;
      s_landed_q    <= '0;
    end else begin
      if (sect_start_i) begin
        s_busy_q[s_alloc_o]      <= 1'b1;
        s_issue_end_q[s_alloc_o] <= p_fetch_i[prog_i].reenc;
        s_landed_q[s_alloc_o]    <= 1'b0;
      end
      if ((piece_fire_i && last_piece_i) || seg_stop_i) begin
        s_issue_end_q[sidx_i] <= 1'b1;
      end
      if (!cmpl_none) begin
        if (cmpl_nojob) begin
          s_busy_q[cmpl_idx] <= 1'b0;
        end else begin
          s_landed_q[cmpl_idx] <= 1'b1;
        end
      end
      if (enc_load) begin
        s_busy_q[enc_idx]   <= 1'b0;
        s_landed_q[enc_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sect_start_i) begin
      s_slot_q[s_alloc_o]   <= slot_i;
      s_prog_q[s_alloc_o]   <= prog_i;
      s_sect_q[s_alloc_o]   <= sect_i;
      s_req_w_q[s_alloc_o]  <= '0;
      s_land_w_q[s_alloc_o] <= '0;
      s_full_q[s_alloc_o]   <= p_fetch_i[prog_i].reenc;
      s_err_q[s_alloc_o]    <= 1'b0;
      s_reenc_q[s_alloc_o]  <= p_fetch_i[prog_i].reenc;
    end
    if (piece_fire_i) begin
      s_req_w_q[sidx_i] <= s_req_w_q[sidx_i] + piece_beats_i;
      if (last_piece_i) begin
        s_full_q[sidx_i] <= 1'b1;
      end
    end
    if (land_fire) begin
      s_land_w_q[land_out.sidx] <= s_land_w_q[land_out.sidx] + word_t'(1);
      if (land_out.err) begin
        s_err_q[land_out.sidx] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_enc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enc_job_valid_o && !enc_job_ready_i |=> enc_job_valid_o && $stable(
      enc_job_o
  ))
  else $error("idn_dma_prog_sec: encode job not held");
  a_bufw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bufw_req_valid_o && !bufw_req_ready_i |=> bufw_req_valid_o && $stable(
      bufw_req_o
  ))
  else $error("idn_dma_prog_sec: buffer write not held");
  a_beat_entry_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_dat_valid_i |-> s_busy_q[beat_d.sidx]
                       && (!s_issue_end_q[beat_d.sidx]
                           || (s_land_w_q[beat_d.sidx] != s_req_w_q[beat_d.sidx])))
  else $error("idn_dma_prog_sec: read beat for a sector entry with nothing outstanding");
  a_beat_in_sector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_v_q |-> (beat_q.word <= shape_rd.last_w))
  else $error("idn_dma_prog_sec: read beat beyond the sector");
  a_land_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_v_q |-> unused_land_ready)
  else $error("idn_dma_prog_sec: landing FIFO full with a beat in the register");
  a_shape_no_collide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sect_start_i && rd_fire |-> (s_alloc_o != beat_d.sidx))
  else $error("idn_dma_prog_sec: read beat for the sector entry being taken");
  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sect_start_i |-> !s_alloc_none_o)
  else $error("idn_dma_prog_sec: sector started without a free entry");
  a_reenc_no_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_dat_valid_i |-> !s_reenc_q[beat_d.sidx]) and (piece_fire_i |-> !s_reenc_q[sidx_i]))
  else $error("idn_dma_prog_sec: read request or beat for a re-encode sector");
  a_piece_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_fire_i || seg_stop_i |-> s_busy_q[sidx_i] && !s_issue_end_q[sidx_i])
  else $error("idn_dma_prog_sec: piece for an idle or ended sector entry");
`endif

endmodule
