// idn_sched_rtq: retry request port of the die scheduler.
// Function: takes the recovery engine's retry requests (one port for every die) into
//   per-die queues, so that no request waits at the port for a die whose request register is
//   full. The die of each tag is kept in a tag-indexed RAM written when its command is
//   accepted, the request in a tag-indexed RAM written at the port; the queue of a die is a
//   linked list of tags through a tag-indexed next RAM. A tag has at most one request
//   outstanding, so it is in at most one list once and the lists never overflow. A
//   round-robin choice over the dies whose request register is free and whose list is not
//   empty pops one head per cycle; the request is completed from the command store (raw,
//   plane mask, block, page, t; whether it is a copyback, and the copyback's chain head from
//   the head RAM read with the store) and handed to its die. A done request without restore is
//   only counted per die: its tag completes at once and may be in use again (even with a
//   retry request of its own) before the die takes it, and the die needs none of its fields.
// Latency: retry_ready_o is always high; a request is in its die's list 2 cycles after the
//   port and is chosen from the cycle after; a chosen request reaches its die 3 cycles
//   after the choice plus the wait for the command store's read port (lowest priority).
// Handshakes: retry_valid_i/retry_ready_o valid/ready; ram_req_o held with ram_tag_o until
//   ram_gnt_i, ram_data_i valid the cycle after the grant; rt_valid_o one-hot pulse to a die
//   whose rt_ready_i is high (asserted).
module idn_sched_rtq
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH,
    localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1,
    localparam int unsigned TW = $clog2(CFG.NUM_TAGS)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Commands accepted: the die of each tag
    input  logic                          cmd_valid_i,
    input  logic           [      TW-1:0] cmd_tag_i,
    input  logic           [      DW-1:0] cmd_die_i,
    // Retry requests from the recovery engine
    input  idn_retry_req_t                retry_i,
    input  logic                          retry_valid_i,
    output logic                          retry_ready_o,
    // Command store read port (fixed priority: this client is served last)
    output logic                          ram_req_o,
    output idn_tag_t                      ram_tag_o,
    input  logic                          ram_gnt_i,
    input  idn_cmd_t                      ram_data_i,
    input  idn_slot_t                     ram_head_i,     // a copyback's chain head, with it
    // Hand-over to the die engines' request registers
    output logic           [NUM_DIES-1:0] rt_valid_o,
    input  logic           [NUM_DIES-1:0] rt_ready_i,
    output sch_rt_t                       rt_o
);

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_sched_rtq: illegal configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Port: always ready. The die of the tag is read here and known in the next cycle.
  // ---------------------------------------------------------------------------------------
  logic                    a_in;
  logic                    b_v_q;  // push stage: the request taken last cycle
  logic                    b_dn_q;  // ... is a done request without restore
  logic           [TW-1:0] b_tag_q;
  logic                    b_push;  // ... goes into its die's list
  logic           [DW-1:0] b_die;
  idn_retry_req_t          req_rd;

  assign retry_ready_o = 1'b1;
  assign a_in          = retry_valid_i && retry_ready_o;
  assign b_push        = b_v_q && !b_dn_q;

  // A tag's command is written long before its retry request: no read of a word written in
  // the same cycle.
  idn_ram_tp #(
      .WIDTH(DW),
      .DEPTH(CFG.NUM_TAGS)
  ) u_die_ram (
      .clk_i    (clk_i),
      .wr_en_i  (cmd_valid_i),
      .wr_addr_i(cmd_tag_i),
      .wr_data_i(cmd_die_i),
      .rd_en_i  (a_in),
      .rd_addr_i(TW'(retry_i.tag)),
      .rd_data_o(b_die)
  );

  // ---------------------------------------------------------------------------------------
  // Pipeline of the chosen requests: G1 waits for the command store, G2 completes the
  // request from it, G3 hands it to the die. A die in the pipeline is not chosen again.
  // ---------------------------------------------------------------------------------------
  logic g1_v_q, g2_v_q, g3_v_q;
  logic [DW-1:0] g1_die_q, g2_die_q, g3_die_q;
  logic [TW-1:0] g1_tag_q;
  logic g1_dn_q, g2_dn_q;  // the chosen request is a counted done request
  logic g2_hp_q;  // the list of the G2 die takes its new head from next RAM
  logic g1_go;  // G1 moves to G2 (the command store read is granted)
  logic g0_go;  // a die may be chosen this cycle

  assign g1_go = g1_v_q && (g1_dn_q || ram_gnt_i);
  assign g0_go = !g1_v_q || g1_dn_q || ram_gnt_i;

  // ---------------------------------------------------------------------------------------
  // Lists: per die a valid bit, head and tail; next pointers in a tag-indexed RAM.
  // ---------------------------------------------------------------------------------------
  logic [NUM_DIES-1:0] lv_q, lv_d, lv_pop;
  logic [NUM_DIES-1:0][TW-1:0] head_q, head_d;
  logic [NUM_DIES-1:0][TW-1:0] tail_q, tail_d;
  logic [NUM_DIES-1:0] in_pipe, elig, gnt;
  logic [DW-1:0] gnt_idx;
  logic          pop_last;  // the tag leaving G1 is the last of its list
  logic          nx_wr;
  logic [TW-1:0] nx_rd;
  logic [NUM_DIES-1:0][TW:0] dn_q, dn_d;  // done requests without restore, per die
  logic [NUM_DIES-1:0] has_dn;

  assign pop_last = g1_tag_q == tail_q[g1_die_q];

  // The pop of a list is committed when G1 moves on; a list whose last tag leaves is empty
  // unless a tag is pushed in the same cycle.
  always_comb begin
    lv_pop = lv_q;
    if (g1_go && !g1_dn_q && pop_last) begin
      lv_pop[g1_die_q] = 1'b0;
    end
  end

  // Push: onto an empty list the tag is head and tail; otherwise it is linked behind the
  // tail (the tail's next word is written). G1 reads its tag's next word in every cycle and
  // G2 uses the read of the cycle the tag left G1; in that cycle the tag is not the tail of
  // a list being pushed (its list is empty then, lv_pop), so that read never meets a write
  // of its word, and a write during G1's wait is read again when the tag leaves.
  assign nx_wr = b_push && lv_pop[b_die];

  always_comb begin
    lv_d   = lv_pop;
    head_d = head_q;
    tail_d = tail_q;
    // The head after a pop that left tags behind: the popped tag's next word, read in G1.
    if (g2_v_q && g2_hp_q) begin
      head_d[g2_die_q] = nx_rd;
    end
    if (b_push) begin
      if (!lv_pop[b_die]) begin
        head_d[b_die] = b_tag_q;
      end
      tail_d[b_die] = b_tag_q;
      lv_d[b_die]   = 1'b1;
    end
  end

  // Counted done requests: one more at the push, one less when one leaves G1.
  always_comb begin
    dn_d = dn_q;
    for (int d = 0; d < NUM_DIES; d++) begin
      has_dn[d] = dn_q[d] != '0;
      if (b_v_q && b_dn_q && (32'(b_die) == d)) begin
        dn_d[d] = dn_d[d] + 1'b1;
      end
      if (g1_go && g1_dn_q && (32'(g1_die_q) == d)) begin
        dn_d[d] = dn_d[d] - 1'b1;
      end
    end
  end

  idn_ram_tp #(
      .WIDTH(TW),
      .DEPTH(CFG.NUM_TAGS)
  ) u_next_ram (
      .clk_i    (clk_i),
      .wr_en_i  (nx_wr),
      .wr_addr_i(tail_q[b_die]),
      .wr_data_i(b_tag_q),
      .rd_en_i  (g1_v_q),
      .rd_addr_i(g1_tag_q),
      .rd_data_o(nx_rd)
  );

  // The request RAM holds a request without its tag: the tag is the word's address, and
  // the request read is completed with the tag that left G1 (g2_tag_q).
  localparam int unsigned REQ_W = $bits(idn_retry_req_t) - IDN_TAG_W;
  logic [REQ_W-1:0] req_wr_body, req_rd_body;
  logic [TW-1:0] g2_tag_q;

  assign req_wr_body = retry_i[REQ_W-1:0];

  idn_ram_tp #(
      .WIDTH(REQ_W),
      .DEPTH(CFG.NUM_TAGS)
  ) u_req_ram (
      .clk_i    (clk_i),
      .wr_en_i  (a_in),
      .wr_addr_i(TW'(retry_i.tag)),
      .wr_data_i(req_wr_body),
      .rd_en_i  (g1_v_q),
      .rd_addr_i(g1_tag_q),
      .rd_data_o(req_rd_body)
  );

  assign req_rd = {idn_tag_t'(g2_tag_q), req_rd_body};

  // ---------------------------------------------------------------------------------------
  // Choice: round-robin over the dies with a queued request and a free request register.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      in_pipe[d] = (g1_v_q && (32'(g1_die_q) == d)) || (g2_v_q && (32'(g2_die_q) == d)) ||
                   (g3_v_q && (32'(g3_die_q) == d));
      elig[d] = g0_go && (lv_q[d] || has_dn[d]) && rt_ready_i[d] && !in_pipe[d];
    end
  end

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (elig),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (1'b1),
      .lock_i   (1'b0)
  );

  assign ram_req_o = g1_v_q && !g1_dn_q;
  assign ram_tag_o = idn_tag_t'(g1_tag_q);

  for (genvar d = 0; d < NUM_DIES; d++) begin : g_give
    assign rt_valid_o[d] = g3_v_q && (32'(g3_die_q) == d);
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_v_q  <= 1'b0;
      g1_v_q <= 1'b0;
      g2_v_q <= 1'b0;
      g3_v_q <= 1'b0;
      lv_q   <= '0;
      dn_q   <= '0;
    end else begin
      b_v_q  <= a_in;
      g1_v_q <= (gnt != '0) || (g1_v_q && !g1_go);
      g2_v_q <= g1_go;
      g3_v_q <= g2_v_q;
      lv_q   <= lv_d;
      dn_q   <= dn_d;
    end
  end

  // The die indices select valids: reset, although only used with their stage valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_die_q <= '0;
      g2_die_q <= '0;
      g3_die_q <= '0;
    end else begin
      if (gnt != '0) begin
        g1_die_q <= gnt_idx;
      end
      if (g1_go) begin
        g2_die_q <= g1_die_q;
      end
      if (g2_v_q) begin
        g3_die_q <= g2_die_q;
      end
    end
  end

  // Head and tail of an empty list are not used; head_q and tail_q follow the list state.
  always_ff @(posedge clk_i) begin
    if (a_in) begin
      b_tag_q <= TW'(retry_i.tag);
      b_dn_q  <= retry_i.done && !retry_i.restore;
    end
    // A die's counted done requests go first: they end its exclusivity.
    if (gnt != '0) begin
      g1_tag_q <= head_q[gnt_idx];
      g1_dn_q  <= has_dn[gnt_idx];
    end
    if (g1_go) begin
      g2_hp_q  <= !g1_dn_q && !pop_last;
      g2_dn_q  <= g1_dn_q;
      g2_tag_q <= g1_tag_q;
    end
    if (g2_v_q) begin
      rt_o.req        <= g2_dn_q ? SCH_RT_DONE : req_rd;
      rt_o.cb         <= ram_data_i.kind == IDN_NOP_COPYBACK;
      rt_o.head       <= ram_head_i;
      rt_o.raw        <= ram_data_i.raw;
      rt_o.plane_mask <= ram_data_i.plane_mask;
      rt_o.block      <= ram_data_i.block;
      rt_o.page       <= ram_data_i.page;
      rt_o.t          <= ram_data_i.t;
    end
    head_q <= head_d;
    tail_q <= tail_d;
  end

`ifndef SYNTHESIS
  // The request RAM is addressed by tag: every tag is below NUM_TAGS.
  a_req_tag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_in |-> (32'(retry_i.tag) < CFG.NUM_TAGS));
  // Every tag is in at most one list once (a tag has one request outstanding at a time):
  // then no list overflows. One bit per tag, set at the push, cleared when the tag leaves.
  logic [CFG.NUM_TAGS-1:0] queued_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (b_push) begin
        queued_q[b_tag_q] <= 1'b1;
      end
      if (g1_go && !g1_dn_q) begin
        queued_q[g1_tag_q] <= 1'b0;
      end
    end
  end
  a_no_dup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_push |-> !queued_q[b_tag_q])
  else $error("idn_sched_rtq: a second request of tag %0d queued", b_tag_q);
  a_tag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_valid_i |-> (32'(retry_i.tag) < CFG.NUM_TAGS));
  // The port never waits: its ready depends on no die's state.
  a_port_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_ready_o);
  a_no_cmd_same_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(a_in && cmd_valid_i && (cmd_tag_i == TW'(retry_i.tag))));
  // The die's request register is free when its request arrives.
  a_give_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) g3_v_q |-> rt_ready_i[g3_die_q]);
  a_give_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rt_valid_o));
  a_ram_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_req_o && !ram_gnt_i |=> ram_req_o && $stable(
      ram_tag_o
  ));
  a_pop_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g1_v_q |-> (g1_dn_q ? has_dn[g1_die_q] : lv_q[g1_die_q]));
  a_dn_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_v_q && b_dn_q |-> (dn_q[b_die] < (TW + 1)'(CFG.NUM_TAGS)));
  // The RAM reads whose data is used never meet a write of the same word: the next word of
  // a tag leaving G1, and its request word.
  a_ram_no_collide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g1_go && !g1_dn_q |-> !(nx_wr && (tail_q[b_die] == g1_tag_q)) &&
                          !(a_in && (TW'(retry_i.tag) == g1_tag_q)));

  localparam int unsigned WAIT_MAX = 2 * NUM_DIES + 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 2);

  // Reference of the port, for the checks below only: per die its listed requests in
  // arrival order (a ring of NUM_TAGS words, a tag being listed at most once) and its counted
  // done requests; the die of each tag as its command was accepted.
  logic           [    DW-1:0] sva_die_of  [CFG.NUM_TAGS];
  idn_retry_req_t              sva_ring    [    NUM_DIES] [CFG.NUM_TAGS];
  logic           [    TW-1:0] sva_head    [    NUM_DIES];
  logic           [      TW:0] sva_len     [    NUM_DIES];
  logic           [      TW:0] sva_dn      [    NUM_DIES];
  logic           [    DW-1:0] sva_in_die;
  logic                        sva_in_dn;
  logic           [    DW-1:0] sva_out_die;
  logic                        sva_out_dn;
  logic                        sva_give_ok;
  logic           [WAIT_W-1:0] sva_wait_q  [    NUM_DIES];

  assign sva_in_die = sva_die_of[TW'(retry_i.tag)];
  assign sva_in_dn  = retry_i.done && !retry_i.restore;
  assign sva_out_dn = rt_o.req.done && !rt_o.req.restore;

  always_comb begin
    sva_out_die = '0;
    for (int d = 0; d < NUM_DIES; d++) begin
      if (rt_valid_o[d]) sva_out_die = DW'(d);
    end
    sva_give_ok = sva_out_dn ? ((sva_dn[sva_out_die] != '0) && (rt_o.req == SCH_RT_DONE)) :
                  ((sva_len[sva_out_die] != '0) &&
                   (rt_o.req == sva_ring[sva_out_die][sva_head[sva_out_die]]));
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      sva_die_of[cmd_tag_i] <= cmd_die_i;
    end
  end

  for (genvar d = 0; d < NUM_DIES; d++) begin : g_sva_die
    logic in_list;
    logic in_cnt;
    logic out_list;
    logic out_cnt;
    assign in_list  = a_in && !sva_in_dn && (sva_in_die == DW'(d));
    assign in_cnt   = a_in && sva_in_dn && (sva_in_die == DW'(d));
    assign out_list = rt_valid_o[d] && !sva_out_dn;
    assign out_cnt  = rt_valid_o[d] && sva_out_dn;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sva_head[d]   <= '0;
        sva_len[d]    <= '0;
        sva_dn[d]     <= '0;
        sva_wait_q[d] <= '0;
      end else begin
        sva_head[d] <= sva_head[d] + TW'(out_list);
        sva_len[d]  <= sva_len[d] + (TW + 1)'(in_list) - (TW + 1)'(out_list);
        sva_dn[d]   <= sva_dn[d] + (TW + 1)'(in_cnt) - (TW + 1)'(out_cnt);
        if (((sva_len[d] == '0) && (sva_dn[d] == '0)) || !rt_ready_i[d] || rt_valid_o[d]) begin
          sva_wait_q[d] <= '0;
        end else if ((32'(sva_wait_q[d]) <= WAIT_MAX) && !(ram_req_o && !ram_gnt_i)) begin
          sva_wait_q[d] <= sva_wait_q[d] + WAIT_W'(1);
        end
      end
    end
    always_ff @(posedge clk_i) begin
      if (in_list) begin
        sva_ring[d][TW'(sva_head[d]+TW'(sva_len[d]))] <= retry_i;
      end
    end
    // A ready die with a request waiting gets one within WAIT_MAX cycles, not counting the
    // cycles the command store holds this port's read (every other die chosen once first,
    // then the three stages and the two cycles from the port into the list).
    a_give_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sva_wait_q[d]) <= WAIT_MAX)
    else $error("idn_sched_rtq: die %0d ready with a request waiting too long", d);
  end

  // Every hand-over is the die's oldest listed request, whole, or one of its counted done
  // requests: in order per die, nothing lost, duplicated or invented.
  a_give_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rt_valid_o != '0) |-> sva_give_ok)
  else $error("idn_sched_rtq: hand-over to die %0d out of order or unknown", sva_out_die);
`endif

endmodule
