// idn_corr_rmw: read-modify-write engine of the correction unit on its buffer port.
// Function: takes error-mask words and end markers from NE error-word queues (idn_corr_q,
//   round-robin, one a cycle; only words of CORRECTED sectors arrive). A word is allocated
//   an entry of an in-order table of NT entries (slot, word, mask); its read is issued,
//   the response is XORed into the entry and the entry is written back, then freed when
//   the write is accepted. Writes have priority on the port, so reads go back to back
//   while earlier words are written. A word is not taken while the table holds the same
//   slot and word (no read of a word whose write is pending); a word of a killed
//   (aborted) slot is dropped. An end marker records how many words were taken before it;
//   its result leaves once as many writes were accepted, so a sector's result follows its
//   last write.
// Latency: word taken to its read on the port 2 cycles, response to write 2 cycles; end
//   marker to result 1 cycle after the sector's last write was accepted.
// Handshakes: word streams valid/ready; buffer request valid/ready from a register,
//   responses in request order with no back-pressure (each read has its entry); result
//   valid/ready.
module idn_corr_rmw #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    parameter int unsigned NE = CFG.NUM_LANES,
    localparam int unsigned DW = CFG.AXI_DW
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    // Word streams of the error-word queues
    input  logic                  [             NE-1:0]                           wrd_end_i,
    input  idn_pkg::idn_slot_t    [             NE-1:0]                           wrd_slot_i,
    input  logic                  [             NE-1:0][idn_pkg::IDN_BWORD_W-1:0] wrd_idx_i,
    input  logic                  [             NE-1:0][                  DW-1:0] wrd_mask_i,
    input  logic                  [             NE-1:0]                           wrd_valid_i,
    output logic                  [             NE-1:0]                           wrd_ready_o,
    // Sector results of the queues, popped with their end markers
    input  idn_pkg::idn_sec_res_t [             NE-1:0]                           end_i,
    output logic                  [             NE-1:0]                           end_ready_o,
    // Slots of aborted jobs: no more writes
    input  logic                  [CFG.BUF_SECTORS-1:0]                           kill_i,
    // Buffer client port of the correction unit
    output buf_req_t                                                              buf_req_o,
    output logic                                                                  buf_req_valid_o,
    input  logic                                                                  buf_req_ready_i,
    input  buf_rsp_t                                                              buf_rsp_i,
    input  logic                                                                  buf_rsp_valid_i,
    // Sector results, after their writes
    output idn_pkg::idn_sec_res_t                                                 res_o,
    output logic                                                                  res_valid_o,
    input  logic                                                                  res_ready_i
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_corr_rmw: illegal configuration");
  end

  import idn_pkg::*;

  localparam int unsigned NT = 8;  // table entries: words between take and write accept
  localparam int unsigned PTR_W = $clog2(NT);
  localparam int unsigned PD_D = 4;  // end markers waiting for their writes
  // Word counters: a marker waits at most for NT writes, and while a released marker waits
  // for the output, at most (PD_D + NE) sectors of words are written; the counters must
  // not wrap by half their range in that time.
  localparam int unsigned CNT_W = 16;
  localparam int unsigned NE_W = (NE > 1) ? $clog2(NE) : 1;
  localparam int unsigned SI_W = $clog2(CFG.BUF_SECTORS);  // slot index into the slot state

  if ((PD_D + NE) * idn_slot_words(CFG) + NT >= (1 << (CNT_W - 1))) begin : g_check_cnt
    $fatal(1, "idn_corr_rmw: word counters too narrow");
  end

  typedef logic [PTR_W:0] ptr_t;  // table pointer with a wrap bit
  typedef logic [CNT_W-1:0] cnt_t;

  typedef struct packed {
    idn_sec_res_t res;
    cnt_t         seq;  // words taken before the marker
  } pend_t;

  // ---------------------------------------------------------------------------------------
  // Table: entries allocated and freed in order; al_q alloc, rd_q next read, rs_q next
  // response, wr_q next write (each pointer at or behind the one before)
  // ---------------------------------------------------------------------------------------
  logic      [  NT-1:0]                  tv_q;  // entry in use (until its write is accepted)
  idn_slot_t [  NT-1:0]                  tslot_q;
  logic      [  NT-1:0][IDN_BWORD_W-1:0] tidx_q;
  logic      [  NT-1:0][         DW-1:0] tdat_q;  // mask, then mask XOR read data
  ptr_t                                  al_q;
  ptr_t                                  rd_q;
  ptr_t                                  rs_q;
  ptr_t                                  wr_q;
  cnt_t                                  take_cnt_q;
  cnt_t                                  wdone_cnt_q;

  logic                                  full;
  logic      [  NE-1:0]                  hazard;
  logic      [  NE-1:0]                  killed;
  logic      [  NE-1:0]                  req;
  logic      [  NE-1:0]                  gnt;
  logic      [NE_W-1:0]                  gnt_idx;
  logic                                  take;
  logic                                  take_word;
  logic                                  take_end;
  logic                                  alloc;
  logic                                  pd_in_ready;

  assign full = tv_q[al_q[PTR_W-1:0]];

  for (genvar e = 0; e < NE; e++) begin : g_req
    logic [NT-1:0] hit;
    for (genvar k = 0; k < NT; k++) begin : g_hit
      assign hit[k] = tv_q[k] && (tslot_q[k] == wrd_slot_i[e]) && (tidx_q[k] == wrd_idx_i[e]);
    end
    assign hazard[e] = (hit != '0);
    assign killed[e] = kill_i[wrd_slot_i[e][SI_W-1:0]];
    assign req[e] = wrd_valid_i[e] && (wrd_end_i[e] ? pd_in_ready :
                                       (killed[e] || (!full && !hazard[e])));
  end

  // Every grant is a transfer: the requests already include the room downstream.
  idn_rr_arb #(
      .N(NE)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (take),
      .lock_i   (1'b0)
  );

  assign take        = (gnt != '0);
  assign take_end    = take && wrd_end_i[gnt_idx];
  assign take_word   = take && !wrd_end_i[gnt_idx];
  assign alloc       = take_word && !killed[gnt_idx];
  assign wrd_ready_o = gnt;
  assign end_ready_o = gnt & wrd_end_i;

  // ---------------------------------------------------------------------------------------
  // Port request register; writes first
  // ---------------------------------------------------------------------------------------
  buf_req_t             rq_q;
  logic                 rq_v_q;
  logic     [PTR_W-1:0] rq_ent_q;  // entry of the write in the register
  logic                 rq_load;
  logic                 sel_wr;
  logic                 sel_rd;
  logic                 wr_acc;
  logic     [PTR_W-1:0] wr_ent;
  logic     [PTR_W-1:0] rd_ent;
  logic     [PTR_W-1:0] rs_ent;

  assign wr_ent  = wr_q[PTR_W-1:0];
  assign rd_ent  = rd_q[PTR_W-1:0];
  assign rs_ent  = rs_q[PTR_W-1:0];
  assign rq_load = !rq_v_q || buf_req_ready_i;
  assign sel_wr  = (wr_q != rs_q);
  assign sel_rd  = !sel_wr && (rd_q != al_q);
  assign wr_acc  = rq_v_q && buf_req_ready_i && rq_q.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_v_q <= 1'b0;
      al_q <= '0;
      rd_q <= '0;
      rs_q <= '0;
      wr_q <= '0;
      tv_q <= '0;
      take_cnt_q <= '0;
      wdone_cnt_q <= '0;
    end else begin
      if (rq_load) begin
        rq_v_q <= sel_wr || sel_rd;
      end
      if (rq_load && sel_wr) begin
        wr_q <= wr_q + 1'b1;
      end
      if (rq_load && sel_rd) begin
        rd_q <= rd_q + 1'b1;
      end
      if (buf_rsp_valid_i) begin
        rs_q <= rs_q + 1'b1;
      end
      if (alloc) begin
        al_q       <= al_q + 1'b1;
        take_cnt_q <= take_cnt_q + 1'b1;
      end
      if (wr_acc) begin
        wdone_cnt_q <= wdone_cnt_q + 1'b1;
      end
      for (int unsigned k = 0; k < NT; k++) begin
        if (alloc && (al_q[PTR_W-1:0] == PTR_W'(k))) begin
          tv_q[k] <= 1'b1;
        end else if (wr_acc && (rq_ent_q == PTR_W'(k))) begin
          tv_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_load && sel_wr) begin
      rq_q.we    <= 1'b1;
      rq_q.slot  <= tslot_q[wr_ent];
      rq_q.word  <= tidx_q[wr_ent];
      rq_q.wdata <= tdat_q[wr_ent];
      rq_ent_q   <= wr_ent;
    end else if (rq_load && sel_rd) begin
      rq_q.we    <= 1'b0;
      rq_q.slot  <= tslot_q[rd_ent];
      rq_q.word  <= tidx_q[rd_ent];
      rq_q.wdata <= '0;
    end
    for (int unsigned k = 0; k < NT; k++) begin
      if (alloc && (al_q[PTR_W-1:0] == PTR_W'(k))) begin
        tslot_q[k] <= wrd_slot_i[gnt_idx];
        tidx_q[k]  <= wrd_idx_i[gnt_idx];
        tdat_q[k]  <= wrd_mask_i[gnt_idx];
      end else if (buf_rsp_valid_i && (rs_ent == PTR_W'(k))) begin
        tdat_q[k] <= tdat_q[k] ^ buf_rsp_i.rdata;
      end
    end
  end

  assign buf_req_o       = rq_q;
  assign buf_req_valid_o = rq_v_q;

  // ---------------------------------------------------------------------------------------
  // End markers: released when every word taken before them was written
  // ---------------------------------------------------------------------------------------
  pend_t pd_in;
  pend_t pd_out;
  logic pd_valid;
  cnt_t pd_diff;
  logic [$clog2(PD_D+1)-1:0] pd_cnt;

  assign pd_in.res = end_i[gnt_idx];
  assign pd_in.seq = take_cnt_q;

  idn_fifo #(
      .T    (pend_t),
      .DEPTH(PD_D)
  ) u_pend (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_end),
      .in_ready_o (pd_in_ready),
      .in_data_i  (pd_in),
      .out_valid_o(pd_valid),
      .out_ready_i(res_valid_o && res_ready_i),
      .out_data_o (pd_out),
      .count_o    (pd_cnt)
  );

  assign pd_diff     = wdone_cnt_q - pd_out.seq;
  assign res_valid_o = pd_valid && !pd_diff[CNT_W-1];
  assign res_o       = pd_out.res;

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_req_valid_o && !buf_req_ready_i |=> buf_req_valid_o && $stable(
      buf_req_o
  ));
  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_o
  ));
  // Pointer order: wr <= rs <= rd <= al <= wr + NT
  a_ptr_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ptr_t'(al_q - wr_q) <= ptr_t'(NT)) && (ptr_t'(rd_q - rs_q) <= ptr_t'(al_q - rs_q)) &&
    (ptr_t'(rs_q - wr_q) <= ptr_t'(rd_q - wr_q)));
  // A response only for an issued read; allocation only of a free entry
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rsp_valid_i |-> (rs_q != rd_q));
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !full);
  a_pend_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_end |-> pd_in_ready);
  a_pend_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pd_cnt) <= PD_D);
  a_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_word |-> 32'(wrd_slot_i[gnt_idx]) < CFG.BUF_SECTORS);
`endif

endmodule
