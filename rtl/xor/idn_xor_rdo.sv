// idn_xor_rdo: XOR read-out unit (descriptor opcode 11: an XOR context to host memory).
// Function: takes one read-out at a time from the front end (tag, context, sector mask),
//   looks up its scatter list by tag, sends the context's read request (the front end
//   passes it to the XOR engine as IDN_XOR_READOUT) and consumes the engine's read-out
//   stream: the words of an unselected sector are dropped; a selected sector, the k-th of
//   the mask (context sector p * SPP + i is mask bit 16p + i), goes to host offset k * S
//   through the scatter list, one AXI write per segment piece on its own write client,
//   the stream held while a piece's request waits. A poisoned context (one beat with
//   poison) writes nothing and completes XOR_POISONED; otherwise the completion follows
//   the last write response: OK, or AXI_ERR after an error response (the rest is still
//   written). Abort (the read-out's tag, from its take to its completion request; a
//   request that the front end marked aborted): before the read request is presented, no
//   read; after it, the stream is taken and dropped to its last beat, a piece already
//   requested is written whole and its responses awaited; the completion is ABORTED.
//   Deadlock: the read request is sent only when the unit can take every beat
//   (the unit waits on nothing but its own AXI writes and the stream), and its write
//   requests are presented only after the read request was taken, so a write burst that
//   waits for stream words never waits behind a sweep that has not started.
// Latency: list lookup 2 cycles; per piece 2 cycles from the last beat to the next request.
// Handshakes: valid/ready on every port; sgl_i/sgl_valid_i without ready (in order, fixed
//   latency); ro_i held stable by the engine while not taken.
module idn_xor_rdo #(
    parameter idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter type               mem_req_t  = logic,
    parameter type               mem_wdat_t = logic,
    parameter type               mem_wrsp_t = logic
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Read-outs from the front end
    input  idn_pkg::idn_xro_req_t                           req_i,
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    // Abort by tag
    input  logic                                            abort_valid_i,
    input  idn_pkg::idn_tag_t                               abort_tag_i,
    // Scatter-list lookup (tag table)
    output idn_pkg::idn_tag_t                               sgl_tag_o,
    output logic                                            sgl_valid_o,
    input  logic                                            sgl_ready_i,
    input  idn_pkg::idn_sgl_t                               sgl_i,
    input  logic                                            sgl_valid_i,
    // Context read request (front end, to the engine's command port)
    output logic                  [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_o,
    output logic                                            xrd_valid_o,
    input  logic                                            xrd_ready_i,
    // XOR engine read-out stream
    input  idn_pkg::idn_xor_ro_t                            ro_i,
    input  logic                  [         CFG.AXI_DW-1:0] ro_data_i,
    input  logic                                            ro_valid_i,
    output logic                                            ro_ready_o,
    // AXI master write client
    output mem_req_t                                        wr_req_o,
    output logic                                            wr_req_valid_o,
    input  logic                                            wr_req_ready_i,
    output mem_wdat_t                                       wr_dat_o,
    output logic                                            wr_dat_valid_o,
    input  logic                                            wr_dat_ready_i,
    input  mem_wrsp_t                                       wr_rsp_i,
    input  logic                                            wr_rsp_valid_i,
    output logic                                            wr_rsp_ready_o,
    // Completion request
    output idn_pkg::idn_cpl_req_t                           cpl_o,
    output logic                                            cpl_valid_o,
    input  logic                                            cpl_ready_i
);

  import idn_pkg::*;

  localparam int unsigned WB = CFG.AXI_DW / 8;
  localparam int unsigned UW = IDN_SEG_UNIT / WB;  // words per 64-byte unit
  localparam int unsigned DWORDS = idn_data_words(CFG);  // words per sector
  localparam int unsigned SEC_UNITS = CFG.SECTOR_BYTES / IDN_SEG_UNIT;
  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned UNIT_W = 10;
  localparam int unsigned WW = IDN_BWORD_W;
  localparam int unsigned PC_W = 8;  // pieces of one read-out (at most 32 sectors x 8)

  if ((WB > IDN_SEG_UNIT) || (CFG.SECTOR_BYTES % IDN_SEG_UNIT != 0)) begin : g_check_unit
    $fatal(1, "idn_xor_rdo: words wider than 64 bytes or sectors not in 64-byte units");
  end

  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [WW-1:0] word_t;
  typedef logic [PC_W-1:0] pcnt_t;

  typedef enum logic [3:0] {
    R_IDLE,
    R_SGL_REQ,   // scatter-list request
    R_SGL_WAIT,  // its response
    R_RD,        // read request of the context
    R_BEAT,      // first beat of a sector (or the poisoned beat)
    R_SKIP,      // dropping an unselected sector
    R_K,         // ordinal of a selected sector
    R_SEG,       // segment lookup of the next piece
    R_REQ,       // write request of the piece
    R_DATA,      // the piece's beats
    R_RSP,       // waiting for the write responses
    R_CPL,       // completion request
    R_DRAIN      // aborted: the rest of the stream dropped
  } st_e;

  st_e                               st_q;
  idn_xro_req_t                      cur_q;
  logic                              poison_q;
  logic                              err_q;
  logic                              ab_q;  // aborted (status ABORTED)
  logic                              ab_now;  // an abort names the read-out in this cycle
  logic                              xrd_pres_q;  // the read request is presented
  logic                              last_q;  // the stream's last beat was taken
  pcnt_t                             pieces_q;
  pcnt_t                             rsps_q;
  unit_t                             off_q;
  unit_t                             units_left_q;
  unit_t                             piece_units_q;
  word_t                             beats_left_q;
  logic         [               5:0] k_q;
  idn_sect_t                         sect_q;  // sector being written

  // Scatter list
  logic                              sgl_load;
  logic                              sgl_ready;
  idn_smask_t                        unused_cmd_mask;
  logic                              seg_ok;
  logic         [IDN_SEG_ADDR_W-1:0] seg_addr;
  unit_t                             seg_off;
  unit_t                             seg_left;

  assign sgl_load = (st_q == R_SGL_WAIT) && sgl_valid_i;

  idn_dma_sgl #(
      .UNIT_W(UNIT_W)
  ) u_sgl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (sgl_load),
      .sgl_i     (sgl_i),
      .ready_o   (sgl_ready),
      .cmd_mask_o(unused_cmd_mask),
      .off_i     (off_q),
      .ok_o      (seg_ok),
      .seg_addr_o(seg_addr),
      .seg_off_o (seg_off),
      .seg_left_o(seg_left)
  );

  // The head beat's sector: selected, and its ordinal among the selected sectors.
  idn_sect_t        sect_bit;
  idn_smask_t       below;
  logic       [5:0] k_d;
  logic             selected;

  assign sect_bit = idn_sect_to_bit(SPP, ro_i.sect);
  assign below    = cur_q.sect_mask & ((idn_smask_t'(1) << sect_bit) - idn_smask_t'(1));
  assign selected = cur_q.sect_mask[sect_bit];

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_k (
      .in_i (below),
      .cnt_o(k_d)
  );

  // Stream and write data
  logic take_skip;
  logic take_poison;
  logic take_data;
  logic piece_fire;

  assign take_poison = (st_q == R_BEAT) && ro_valid_i && ro_i.poison;
  assign take_skip      = ((st_q == R_SKIP) || (st_q == R_DRAIN) || ((st_q == R_BEAT) && ab_q)) &&
                          ro_valid_i;
  assign take_data = (st_q == R_DATA) && ro_valid_i && wr_dat_ready_i;
  assign ro_ready_o = take_poison || take_skip || ((st_q == R_DATA) && wr_dat_ready_i);
  assign wr_dat_valid_o = (st_q == R_DATA) && ro_valid_i;
  assign wr_dat_o.data = ro_data_i;
  assign wr_dat_o.strb = '1;
  assign wr_dat_o.last = (beats_left_q == word_t'(1));

  assign wr_req_valid_o = (st_q == R_REQ);
  assign piece_fire = wr_req_valid_o && wr_req_ready_i;

  mem_req_t wr_req_q;
  unit_t    piece_units;
  assign piece_units    = (seg_left < units_left_q) ? seg_left : units_left_q;
  assign wr_req_o       = wr_req_q;
  assign wr_rsp_ready_o = 1'b1;

  assign req_ready_o    = (st_q == R_IDLE);
  assign sgl_valid_o    = (st_q == R_SGL_REQ);
  assign sgl_tag_o      = cur_q.tag;
  // A read request once presented stays presented (the front end holds it on the engine's
  // port); an abort before that sends none.
  assign xrd_valid_o    = (st_q == R_RD) && sgl_ready && (!ab_q || xrd_pres_q);
  assign xrd_ctx_o      = cur_q.ctx;
  assign cpl_valid_o    = (st_q == R_CPL);

  always_comb begin
    cpl_o = '0;
    cpl_o.tag = cur_q.tag;
    cpl_o.status = ab_q ? IDN_ST_ABORTED :
                   (poison_q ? IDN_ST_XOR_POISONED : (err_q ? IDN_ST_AXI_ERR : IDN_ST_OK));
  end

  // An abort applies from the cycle the request is taken (it names req_i then) until the
  // completion is requested; the status does not change while the completion waits.
  assign ab_now = abort_valid_i &&
      (((st_q == R_IDLE) && (abort_tag_i == req_i.tag)) ||
       ((st_q != R_IDLE) && (st_q != R_CPL) && (abort_tag_i == cur_q.tag)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xrd_pres_q <= 1'b0;
      ab_q       <= 1'b0;
    end else begin
      xrd_pres_q <= xrd_valid_o && !xrd_ready_i;
      if ((st_q == R_IDLE) && req_valid_i) begin
        ab_q <= req_i.aborted || ab_now;
      end else if (ab_now) begin
        ab_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q     <= R_IDLE;
      poison_q <= 1'b0;
      err_q    <= 1'b0;
      last_q   <= 1'b0;
      pieces_q <= '0;
      rsps_q   <= '0;
    end else begin
      if (wr_rsp_valid_i) begin
        rsps_q <= rsps_q + pcnt_t'(1);
        if (wr_rsp_i.err) err_q <= 1'b1;
      end
      if (piece_fire) pieces_q <= pieces_q + pcnt_t'(1);
      unique case (st_q)
        R_IDLE: begin
          if (req_valid_i) begin
            // One the front end aborted (a parity program or read-out that never left its
            // aside slot) only completes.
            st_q     <= req_i.aborted ? R_CPL : R_SGL_REQ;
            poison_q <= 1'b0;
            err_q    <= 1'b0;
            last_q   <= 1'b0;
            pieces_q <= '0;
            rsps_q   <= '0;
          end
        end
        R_SGL_REQ:  if (sgl_ready_i) st_q <= R_SGL_WAIT;
        R_SGL_WAIT: if (sgl_valid_i) st_q <= R_RD;
        R_RD: begin
          if (xrd_valid_o && xrd_ready_i) st_q <= R_BEAT;
          else if (ab_q && !xrd_pres_q) st_q <= R_CPL;
        end
        R_BEAT: begin
          if (ab_q) begin
            if (take_skip && ro_i.last) st_q <= R_RSP;
            else if (ro_valid_i) st_q <= R_DRAIN;
          end else if (ro_valid_i) begin
            if (ro_i.poison) begin
              poison_q <= 1'b1;
              st_q     <= R_RSP;
            end else begin
              st_q <= selected ? R_K : R_SKIP;
            end
          end
        end
        R_SKIP: begin
          if (take_skip && (32'(ro_i.word) == DWORDS - 1)) begin
            st_q   <= ro_i.last ? R_RSP : R_BEAT;
            last_q <= ro_i.last;
          end
        end
        R_DRAIN:    if (take_skip && ro_i.last) st_q <= R_RSP;
        R_K:        st_q <= R_SEG;
        // An abort stops the sector before its next piece is requested.
        R_SEG:      st_q <= ab_q ? R_DRAIN : R_REQ;
        R_REQ:      if (piece_fire) st_q <= R_DATA;
        R_DATA: begin
          if (take_data && (beats_left_q == word_t'(1))) begin
            if (ab_q) begin
              st_q   <= ro_i.last ? R_RSP : R_DRAIN;
              last_q <= ro_i.last;
            end else if (units_left_q != '0) begin
              st_q <= R_SEG;
            end else begin
              st_q   <= ro_i.last ? R_RSP : R_BEAT;
              last_q <= ro_i.last;
            end
          end
        end
        R_RSP: begin
          if ((rsps_q == pieces_q) && !wr_rsp_valid_i) st_q <= R_CPL;
        end
        R_CPL:      if (cpl_ready_i) st_q <= R_IDLE;
        default:    st_q <= R_IDLE;
      endcase
    end
  end

  // Offsets: the k-th selected sector starts at unit k * S / 64 of the host buffer.
  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      cur_q <= req_i;
    end
    if (st_q == R_K) begin
      k_q          <= k_d;
      sect_q       <= ro_i.sect;
      off_q        <= unit_t'(32'(k_d) * SEC_UNITS);
      units_left_q <= unit_t'(SEC_UNITS);
    end
    // The piece: the rest of the sector or of the segment, whichever ends first.
    if (st_q == R_SEG) begin
      piece_units_q  <= piece_units;
      wr_req_q.addr  <= CFG.AXI_AW'({seg_addr + IDN_SEG_ADDR_W'(seg_off), 6'b0});
      wr_req_q.beats <= IDN_MBEATS_W'(32'(piece_units) * UW);
      wr_req_q.ctx   <= '0;
      beats_left_q   <= word_t'(32'(piece_units) * UW);
    end
    if (piece_fire) begin
      off_q        <= off_q + piece_units_q;
      units_left_q <= units_left_q - piece_units_q;
    end
    if (take_data) begin
      beats_left_q <= beats_left_q - word_t'(1);
    end
  end

  // Kept for the waveform: the sector's ordinal, the stream's end and the abort mark (used
  // at the take); the response's context (one client, one request at a time in order) is
  // not needed.
  logic unused_k;
  assign unused_k = ^{k_q, last_q, wr_rsp_i.ctx, cur_q.aborted};

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("idn_xor_rdo: write request not held");
  a_seg_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (st_q == R_SEG) |-> seg_ok)
  else $error("idn_xor_rdo: sector beyond the scatter list");
  a_sector_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (st_q == R_BEAT) && ro_valid_i && !ro_i.poison |-> (ro_i.word == '0))
  else $error("idn_xor_rdo: a sector's stream does not start at word 0");
  a_piece_sector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_data |-> (ro_i.sect == sect_q) && !ro_i.poison)
  else $error("idn_xor_rdo: a piece's beat of another sector");
  a_rsp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> (rsps_q != pieces_q))
  else $error("idn_xor_rdo: write response without a request");
  a_xrd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xrd_valid_o && !xrd_ready_i |=> xrd_valid_o && $stable(
      xrd_ctx_o
  ))
  else $error("idn_xor_rdo: read request not held");
`endif

endmodule
