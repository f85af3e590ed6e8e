// idn_sched_res: buffer reservations of the die scheduler.
// Function: one reservation outstanding at the buffer manager at a time, and only one that
//   the buffer grants at once: two classes, each all-or-nothing and in order within itself.
//   Reads: the read or retry request of one die, chosen round-robin into the read head
//   (dies with channel-share priority first), which waits until its count fits the free
//   slots (without priority: and leaves MAX_RD free). Programs: the oldest program in command
//   order (an order FIFO filled at acceptance; a stale head, whose entry was cut, is
//   dropped), which waits until its count fits the free slots and the program room. A class
//   that waits does not hold the other; they alternate when both fit. A program's granted
//   chain is passed on as a fetch request (tag, head slot) for its host data.
// Latency: a read is chosen into the head one cycle before it can be taken; a request is
//   taken in the cycle it is chosen and registered to res_req_o; the die sees its take pulse
//   in that cycle and its done pulse with the head in the cycle the response is accepted.
// Handshakes: res_req_o and res_rsp_i valid/ready; fetch_o valid/ready (FIFO output);
//   take and done pulses to the dies; pq_push_i one program per cycle at acceptance.
module idn_sched_res
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W,
    localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Program order, pushed at command acceptance
    input  logic                                                    pq_push_i,
    input  logic         [      DW-1:0]                             pq_die_i,
    input  logic         [      EW-1:0]                             pq_ent_i,
    input  idn_tag_t                                                pq_tag_i,
    input  logic         [IDN_SECT_W:0]                             pq_cnt_i,
    // Die views and pulses
    input  idn_tag_t     [NUM_DIES-1:0][   N_ENT-1:0]               ent_tag_i,
    input  logic         [NUM_DIES-1:0][   N_ENT-1:0][IDN_SECT_W:0] ent_cnt_i,
    input  logic         [NUM_DIES-1:0][   N_ENT-1:0]               ent_prog_q_i,
    input  logic         [NUM_DIES-1:0][   N_ENT-1:0]               ent_prog_ok_i,
    input  logic         [NUM_DIES-1:0][   N_ENT-1:0]               ent_prog_ab_i,
    input  logic         [NUM_DIES-1:0]                             rd_valid_i,
    input  logic         [NUM_DIES-1:0][IDN_SECT_W:0]               rd_cnt_i,
    input  logic         [NUM_DIES-1:0]                             rd_pri_i,
    output logic         [NUM_DIES-1:0]                             rd_defer_o,
    output logic         [NUM_DIES-1:0]                             rd_take_o,
    output logic         [NUM_DIES-1:0]                             rd_done_o,
    output logic         [NUM_DIES-1:0]                             prog_take_o,
    output logic         [      EW-1:0]                             prog_take_ent_o,
    output logic         [NUM_DIES-1:0]                             prog_done_o,
    output logic         [      EW-1:0]                             prog_done_ent_o,
    output idn_slot_t                                               head_o,
    // Buffer manager
    output idn_res_req_t                                            res_req_o,
    output logic                                                    res_req_valid_o,
    input  logic                                                    res_req_ready_i,
    input  idn_res_rsp_t                                            res_rsp_i,
    input  logic                                                    res_rsp_valid_i,
    output logic                                                    res_rsp_ready_o,
    input  logic         [IDN_SLOT_W:0]                             buf_free_i,
    input  logic         [IDN_SLOT_W:0]                             buf_prog_room_i,
    // Program fetch requests (completed from the command store by the caller)
    output logic                                                    fetch_valid_o,
    input  logic                                                    fetch_ready_i,
    output idn_tag_t                                                fetch_tag_o,
    output idn_slot_t                                               fetch_head_o
);

  localparam int unsigned FETCH_Q = 4;
  // Largest read reservation (two planes of a full page). A read without channel priority
  // leaves that many slots free for one that has it, when the buffer holds at least four
  // such reads (datacenter; the boot buffer holds only two).
  localparam int unsigned MAX_RD = CFG.PLANES * idn_pkg::idn_spp(CFG);
  localparam int unsigned NP_KEEP = (CFG.BUF_SECTORS >= 4 * MAX_RD) ? MAX_RD : 0;

  typedef struct packed {
    logic [DW-1:0]       die;
    logic [EW-1:0]       ent;
    idn_tag_t            tag;
    logic [IDN_SECT_W:0] cnt;
  } pq_t;

  typedef struct packed {
    idn_tag_t  tag;
    idn_slot_t head;
  } fq_t;

  // ---------------------------------------------------------------------------------------
  // Program order FIFO. Every program is queued once, so NUM_TAGS entries never overflow.
  // ---------------------------------------------------------------------------------------
  pq_t pq_in, pq_head;
  logic pq_in_ready, pq_valid, pq_pop;
  logic [$clog2(CFG.NUM_TAGS+1)-1:0] pq_count;

  assign pq_in = '{die: pq_die_i, ent: pq_ent_i, tag: pq_tag_i, cnt: pq_cnt_i};

  idn_fifo #(
      .T      (pq_t),
      .DEPTH  (CFG.NUM_TAGS),
      .USE_RAM(CFG.NUM_TAGS * $bits(pq_t) > idn_ram_pkg::IDN_RAM_FLOP_MAX_BITS)
  ) u_prog_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pq_push_i),
      .in_ready_o (pq_in_ready),
      .in_data_i  (pq_in),
      .out_valid_o(pq_valid),
      .out_ready_i(pq_pop),
      .out_data_o (pq_head),
      .count_o    (pq_count)
  );

  logic pq_match, pq_ok, pq_stale, pq_drop;
  assign pq_match = (ent_tag_i[pq_head.die][pq_head.ent] == pq_head.tag) &&
                    ent_prog_q_i[pq_head.die][pq_head.ent];
  assign pq_ok = pq_valid && pq_match && ent_prog_ok_i[pq_head.die][pq_head.ent];
  assign pq_stale = pq_valid && !pq_match;
  // An aborted program at the head is taken without a reservation: its die cuts it.
  assign pq_drop = pq_ok && ent_prog_ab_i[pq_head.die][pq_head.ent];

  // ---------------------------------------------------------------------------------------
  // Choice of the next reservation
  // ---------------------------------------------------------------------------------------
  logic out_q, wait_q, cur_prog_q, prog_turn_q;
  logic     [DW-1:0] cur_die_q;
  logic     [EW-1:0] cur_ent_q;
  idn_tag_t          cur_tag_q;
  logic free_slot, pick_prog, pick_rd, fq_ready, rsp_take;
  logic [NUM_DIES-1:0] rd_gnt;
  logic [      DW-1:0] rd_idx;
  logic rdh_v_q, rdh_live, rd_fit, pq_fit, rdh_load;
  logic [DW-1:0] rdh_die_q;
  logic [IDN_SECT_W:0] pq_cnt;

  assign free_slot = !out_q && !wait_q;

  // Read head: the die whose read (or retry) reservation goes next. The head waits while it
  // does not fit; it is dropped when its die no longer asks (its read was aborted or the
  // channel is in reset). The free count only grows between two grants: this unit is the
  // only one that reserves, and it reads the count after the previous grant took effect.
  // Channel share (idn_sched_share): dies with priority are chosen first, a head without it
  // is dropped when a die with priority asks, and it fits only while it leaves NP_KEEP slots
  // free. A die without priority still reserves whenever no die with priority asks and the
  // slots allow it, so no request waits for priority, only behind it.
  logic [NUM_DIES-1:0] rd_req, rd_req_pri;
  logic rdh_pri, rdh_drop;
  assign rd_req     = rd_valid_i & {NUM_DIES{!rdh_v_q}};
  assign rd_req_pri = rd_req & rd_pri_i;

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ((rd_req_pri != '0) ? rd_req_pri : rd_req),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_idx),
      .ack_i    (rdh_load),
      .lock_i   (1'b0)
  );

  assign rdh_load = rd_gnt != '0;
  assign rdh_live = rdh_v_q && rd_valid_i[rdh_die_q];
  assign rdh_pri = rd_pri_i[rdh_die_q];
  assign rd_fit = rdh_live && ((IDN_SLOT_W + 1)'(rd_cnt_i[rdh_die_q]) <= buf_free_i) &&
                  (rdh_pri ||
                   ((32'(rd_cnt_i[rdh_die_q]) + NP_KEEP) <= 32'(buf_free_i)));
  assign rdh_drop = rdh_v_q && !rdh_pri && ((rd_valid_i & rd_pri_i) != '0);

  // A die whose request has no priority and does not fit: its ready read does not wait for
  // it to carry cache.
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      rd_defer_o[d] = rd_valid_i[d] && !rd_pri_i[d] &&
                      ((32'(rd_cnt_i[d]) + NP_KEEP) > 32'(buf_free_i));
    end
  end
  assign pq_cnt = ent_cnt_i[pq_head.die][pq_head.ent];
  assign pq_fit   = pq_ok && !pq_drop && ((IDN_SLOT_W + 1)'(pq_cnt) <= buf_free_i) &&
                    ((IDN_SLOT_W + 1)'(pq_cnt) <= buf_prog_room_i);

  assign pick_prog = free_slot && pq_fit && (!rd_fit || prog_turn_q);
  assign pick_rd = free_slot && rd_fit && !pick_prog;
  assign pq_pop = pick_prog || pq_stale || pq_drop;

  // The take and done pulses select their die by a compare per die, not by a shift: the
  // synthesis shares shifters whose uses exclude each other (a take needs a free port, a
  // done an outstanding request), and one shared shifter would make the done pulses, which
  // act on the die's entries and block CAM in their own cycle, wait for this cycle's choice
  // across all dies.
  for (genvar d = 0; d < NUM_DIES; d++) begin : g_pulse
    localparam logic [DW-1:0] D = DW'(d);
    assign rd_take_o[d]   = pick_rd && (rdh_die_q == D);
    assign prog_take_o[d] = (pick_prog || pq_drop) && (pq_head.die == D);
    assign rd_done_o[d]   = rsp_take && !cur_prog_q && (cur_die_q == D);
    assign prog_done_o[d] = rsp_take && cur_prog_q && (cur_die_q == D);
  end
  assign prog_take_ent_o = pq_head.ent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdh_v_q   <= 1'b0;
      rdh_die_q <= '0;
    end else if (rdh_load) begin
      rdh_v_q   <= 1'b1;
      rdh_die_q <= rd_idx;
    end else if (pick_rd || (rdh_v_q && !rd_valid_i[rdh_die_q]) || rdh_drop) begin
      rdh_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= 1'b0;
      wait_q      <= 1'b0;
      prog_turn_q <= 1'b0;
    end else begin
      if (pick_rd || pick_prog) begin
        out_q       <= 1'b1;
        prog_turn_q <= pick_rd;
      end else if (res_req_valid_o && res_req_ready_i) begin
        out_q  <= 1'b0;
        wait_q <= 1'b1;
      end
      if (rsp_take) begin
        wait_q <= 1'b0;
      end
    end
  end

  // Source of the outstanding request: it steers the response, so it is reset although only
  // used while wait_q is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_prog_q <= 1'b0;
      cur_die_q  <= '0;
    end else if (pick_rd || pick_prog) begin
      cur_prog_q <= pick_prog;
      cur_die_q  <= pick_prog ? pq_head.die : rdh_die_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_rd || pick_prog) begin
      cur_ent_q       <= pq_head.ent;
      cur_tag_q       <= pq_head.tag;
      res_req_o.prog  <= pick_prog;
      res_req_o.count <= pick_prog ? pq_cnt : rd_cnt_i[rdh_die_q];
    end
  end

  assign res_req_valid_o = out_q;

  // ---------------------------------------------------------------------------------------
  // Response: done pulse to the die; a program's chain goes on to the fetch queue
  // ---------------------------------------------------------------------------------------
  fq_t fq_in, fq_out;
  logic [$clog2(FETCH_Q+1)-1:0] fq_count;

  assign res_rsp_ready_o = wait_q && (!cur_prog_q || fq_ready);
  assign rsp_take        = res_rsp_valid_i && res_rsp_ready_o;
  assign head_o          = res_rsp_i.head_slot;
  assign prog_done_ent_o = cur_ent_q;
  assign fq_in           = '{tag: cur_tag_q, head: res_rsp_i.head_slot};

  idn_fifo #(
      .T    (fq_t),
      .DEPTH(FETCH_Q)
  ) u_fetch_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_take && cur_prog_q),
      .in_ready_o (fq_ready),
      .in_data_i  (fq_in),
      .out_valid_o(fetch_valid_o),
      .out_ready_i(fetch_ready_i),
      .out_data_o (fq_out),
      .count_o    (fq_count)
  );

  assign fetch_tag_o  = fq_out.tag;
  assign fetch_head_o = fq_out.head;

  logic unused;
  assign unused = ^{pq_count, fq_count, pq_head.cnt};

`ifndef SYNTHESIS
  a_pq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pq_push_i |-> pq_in_ready);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_o && !res_req_ready_i |=> res_req_valid_o && $stable(
      res_req_o
  ));
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pick_rd && pick_prog));
  a_rsp_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_rsp_valid_i |-> wait_q);
  // The request at the port fits what the buffer manager reported when it was chosen, and
  // the free count has not shrunk since: it is granted at once.
  a_req_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_o |-> ((IDN_SLOT_W + 1)'(res_req_o.count) <= buf_free_i));
  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      {fetch_tag_o, fetch_head_o}
  ));
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      rd_take_o
  ) && $onehot0(
      prog_take_o
  ) && !(pick_prog && pq_drop));
`endif

endmodule
