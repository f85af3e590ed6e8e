// idn_sched_rtq_props: formal wrapper of idn_sched_rtq.
// Function: a small configuration (NUM_TAGS tags, NUM_CH x DIES_PER_CH dies, else the boot
//   configuration); free commands, retry requests, command store grants and die readiness
//   under the retry port's rules: a request names a tag with a command, in range, not in
//   the cycle of a command of that tag (a_tag_range, a_no_cmd_same_tag); a tag has at most
//   one listed request outstanding (port to hand-over) and a command reuses a tag only
//   without one; done requests without restore (counted, not listed) come at any time,
//   fewer than NUM_TAGS waiting (a_dn_no_wrap); a die's ready falls only when it takes a
//   request; the command store grants only a request, within GNT_WAIT cycles, and answers
//   the cycle after with the tag in the page field. A reference keeps per die the listed
//   requests in arrival order and the counted ones. One-expression assertions, as in
//   idn_sched_rtq: hand-over to one ready die (a_give_onehot, a_give_ready); it is the die's
//   oldest listed request with its command's fields, or a counted one (a_give_order: in
//   order, nothing duplicated or invented); a ready die with a request waiting gets one
//   within WAIT_MAX cycles without command store stalls (a_give_bound: nothing lost); no
//   used RAM read meets a write of its word (a_ram_no_collide); done counts within range
//   (a_dn_no_wrap); the command store request held (a_ram_req_held).
// Latency, handshakes: none (verification only).
module idn_sched_rtq_props
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter int unsigned NUM_TAGS    = 4,
    parameter int unsigned NUM_CH      = 1,
    parameter int unsigned DIES_PER_CH = 2,
    // Command store wait of the environment, cycles (the grant comes by then)
    parameter int unsigned GNT_WAIT    = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 cmd_valid_i,
    input logic           [7:0] cmd_tag_i,
    input logic           [4:0] cmd_die_i,
    input idn_retry_req_t       retry_i,
    input logic                 retry_valid_i,
    input logic                 ram_gnt_i,
    input idn_cmd_t             ram_data_i,
    input idn_slot_t            ram_head_i,
    input logic           [7:0] rt_ready_i
);

  function automatic idn_cfg_t small_cfg();
    idn_cfg_t c;
    c             = IDN_CFG_BOOT;
    c.NUM_TAGS    = NUM_TAGS;
    c.NUM_CH      = NUM_CH;
    c.DIES_PER_CH = DIES_PER_CH;
    return c;
  endfunction

  localparam idn_cfg_t CFG = small_cfg();
  localparam int unsigned ND = NUM_CH * DIES_PER_CH;
  localparam int unsigned DW = (ND > 1) ? $clog2(ND) : 1;
  localparam int unsigned TW = $clog2(NUM_TAGS);
  localparam int unsigned LW = TW + 1;  // list length, 0..NUM_TAGS
  // Longest wait of a ready die with a request, in cycles without a command store stall
  // (its read requested and not granted): every other die chosen once before it, then its
  // own three stages and the two cycles from the port into the list (ND + 6), with margin.
  localparam int unsigned WAIT_MAX = 2 * ND + 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 2);

  // The request bits compared: the tag, the flags and one bit of each other field. Every
  // bit of a request takes the same path (one RAM word, one register), so the other bits
  // are left out of the proof to keep it small.
  function automatic logic [TW+3:0] req_key(idn_retry_req_t r);
    return {r.tag[TW-1:0], r.sect_mask[0], r.retry_idx[0], r.done, r.restore};
  endfunction

  logic              retry_ready;
  logic              ram_req;
  idn_tag_t          ram_tag;
  logic     [ND-1:0] rt_valid;
  sch_rt_t           rt;
  logic     [ND-1:0] rt_ready;

  assign rt_ready = rt_ready_i[ND-1:0];

  idn_sched_rtq #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_tag_i    (cmd_tag_i[TW-1:0]),
      .cmd_die_i    (cmd_die_i[DW-1:0]),
      .retry_i      (retry_i),
      .retry_valid_i(retry_valid_i),
      .retry_ready_o(retry_ready),
      .ram_req_o    (ram_req),
      .ram_tag_o    (ram_tag),
      .ram_gnt_i    (ram_gnt_i),
      .ram_data_i   (ram_data_i),
      .ram_head_i   (ram_head_i),
      .rt_valid_o   (rt_valid),
      .rt_ready_i   (rt_ready),
      .rt_o         (rt)
  );

  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;

  // ---------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------
  logic           [NUM_TAGS-1:0]                       has_cmd_q;
  logic           [NUM_TAGS-1:0][      DW-1:0]         die_of_q;
  logic           [NUM_TAGS-1:0]                       listed_q;
  idn_retry_req_t [NUM_TAGS-1:0]                       req_of_q;
  logic           [      ND-1:0][      LW-1:0]         len_q;
  logic           [      ND-1:0][NUM_TAGS-1:0][TW-1:0] q_q;  // per die, oldest at 0
  logic           [      ND-1:0][      LW-1:0]         dn_q;
  logic           [        LW:0]                       dn_all;

  logic           [      TW-1:0]                       in_tag;
  logic           [      DW-1:0]                       in_die;
  logic                                                in_dn;
  logic                                                in_list;
  logic                                                in_cnt;
  logic           [      DW-1:0]                       out_die;
  logic                                                out_dn;
  logic                                                out_list;
  logic           [      TW-1:0]                       out_tag;

  assign in_tag  = TW'(retry_i.tag);
  assign in_die  = die_of_q[in_tag];
  assign in_dn   = retry_i.done && !retry_i.restore;
  assign in_list = retry_valid_i && !in_dn;
  assign in_cnt  = retry_valid_i && in_dn;

  always @(*) begin
    out_die = '0;
    for (int d = 0; d < ND; d++) begin
      if (rt_valid[d]) out_die = DW'(d);
    end
    dn_all = '0;
    for (int d = 0; d < ND; d++) dn_all += (LW + 1)'(dn_q[d]);
  end
  assign out_dn   = (rt_valid != '0) && rt.req.done && !rt.req.restore;
  assign out_list = (rt_valid != '0) && !out_dn;
  assign out_tag  = q_q[out_die][0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_cmd_q <= '0;
      listed_q  <= '0;
      len_q     <= '0;
      dn_q      <= '0;
    end else begin
      if (cmd_valid_i) begin
        has_cmd_q[cmd_tag_i[TW-1:0]] <= 1'b1;
      end
      if (out_list) begin
        listed_q[out_tag] <= 1'b0;
      end
      if (in_list) begin
        listed_q[in_tag] <= 1'b1;
      end
      for (int d = 0; d < ND; d++) begin
        len_q[d] <= len_q[d] + LW'(in_list && (in_die == DW'(d)))
                    - LW'(out_list && (out_die == DW'(d)));
        dn_q[d] <= dn_q[d] + LW'(in_cnt && (in_die == DW'(d))) - LW'(out_dn && (out_die == DW'(d)));
      end
    end
  end

  // Words of the reference without reset (used only where their valid says).
  always @(posedge clk_i) begin
    if (cmd_valid_i) begin
      die_of_q[cmd_tag_i[TW-1:0]] <= cmd_die_i[DW-1:0];
    end
    if (in_list) begin
      req_of_q[in_tag] <= retry_i;
    end
    for (int d = 0; d < ND; d++) begin
      for (int k = 0; k < NUM_TAGS; k++) begin
        // Pop at the head, then append behind the last remaining entry.
        if (out_list && (out_die == DW'(d))) begin
          q_q[d][k] <= (k + 1 < NUM_TAGS) ? q_q[d][k+1] : q_q[d][k];
        end
        if (in_list && (in_die == DW'(d)) &&
            (32'(len_q[d]) - 32'(out_list && (out_die == DW'(d))) == k)) begin
          q_q[d][k] <= in_tag;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------
  logic          live_q;
  logic [ND-1:0] prev_ready_q;
  logic [ND-1:0] prev_valid_q;
  logic          prev_gnt_q;
  logic [TW-1:0] prev_ram_tag_q;
  logic          prev_ram_req_q;
  logic [   1:0] ram_wait_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= 1'b0;
      prev_ready_q   <= '0;
      prev_valid_q   <= '0;
      prev_gnt_q     <= 1'b0;
      prev_ram_tag_q <= '0;
      prev_ram_req_q <= 1'b0;
      ram_wait_q     <= '0;
    end else begin
      live_q         <= 1'b1;
      prev_ready_q   <= rt_ready;
      prev_valid_q   <= rt_valid;
      prev_gnt_q     <= ram_gnt_i;
      prev_ram_tag_q <= TW'(ram_tag);
      prev_ram_req_q <= ram_req && !ram_gnt_i;
      ram_wait_q     <= (ram_req && !ram_gnt_i) ? ram_wait_q + 2'd1 : 2'd0;
    end
  end

  always @(*) begin
    if (init_q) assume (!rst_ni);
    assume (cmd_tag_i < 8'(NUM_TAGS));
    assume (cmd_die_i < 5'(ND));
    assume (rt_ready_i[7:ND] == '0);
    if (rst_ni) begin
      // Commands: a tag is reused only without a listed request, never in the cycle of a
      // request of the same tag.
      assume (!cmd_valid_i || !listed_q[cmd_tag_i[TW-1:0]]);
      assume (!(cmd_valid_i && retry_valid_i && (cmd_tag_i == 8'(retry_i.tag))));
      // Requests
      if (retry_valid_i) begin
        assume (32'(retry_i.tag) < NUM_TAGS);
        assume (has_cmd_q[in_tag]);
        assume (!listed_q[in_tag]);
        assume (!in_dn || (32'(dn_all) < NUM_TAGS - 1));
      end
      // A die's ready falls only when it takes a request.
      for (int d = 0; d < ND; d++) begin
        if (live_q && prev_ready_q[d] && !prev_valid_q[d]) assume (rt_ready[d]);
      end
      // Command store: grants only a request, within GNT_WAIT cycles; data the cycle after
      // the grant, the tag in the page field.
      assume (!ram_gnt_i || ram_req);
      assume ((32'(ram_wait_q) < GNT_WAIT) || !ram_req || ram_gnt_i);
      if (live_q && prev_gnt_q) assume (ram_data_i.page == IDN_PAGE_W'(prev_ram_tag_q));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------
  logic [ND-1:0][WAIT_W-1:0] wait_q;
  logic [ND-1:0]             wait_ok;

  for (genvar d = 0; d < ND; d++) begin : g_wait
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[d] <= '0;
      end else if (((len_q[d] == '0) && (dn_q[d] == '0)) || !rt_ready[d] || rt_valid[d]) begin
        wait_q[d] <= '0;
      end else if ((32'(wait_q[d]) <= WAIT_MAX) && !(ram_req && !ram_gnt_i)) begin
        wait_q[d] <= wait_q[d] + WAIT_W'(1);
      end
    end
    assign wait_ok[d] = 32'(wait_q[d]) <= WAIT_MAX;
  end

  logic dn_ok;
  always @(*) begin
    dn_ok = 1'b1;
    for (int d = 0; d < ND; d++) dn_ok &= 32'(u_dut.dn_q[d]) < NUM_TAGS;
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // a_port_ready
      assert (retry_ready);
      // a_give_onehot
      assert ((rt_valid & (rt_valid - ND'(1))) == '0);
      // a_give_ready
      assert ((rt_valid & ~rt_ready) == '0);
      // a_give_order: a counted done request of the die ...
      assert (!out_dn || ((dn_q[out_die] != '0) && (req_key(rt.req) == req_key(SCH_RT_DONE))));
      // ... or its oldest listed request, whole, completed from its tag's command
      assert (!out_list || ((len_q[out_die] != '0) && (req_key(
          rt.req
      ) == req_key(
          req_of_q[out_tag]
      )) && (rt.page == IDN_PAGE_W'(out_tag))));
      // a_give_bound
      assert (&wait_ok);
      // a_ram_no_collide: next-pointer read of a tag leaving G1, request read
      assert (!(u_dut.g1_go && !u_dut.g1_dn_q && u_dut.nx_wr &&
                (u_dut.tail_q[u_dut.b_die] == u_dut.g1_tag_q)));
      assert (!(u_dut.g1_go && !u_dut.g1_dn_q && u_dut.a_in &&
                (TW'(retry_i.tag) == u_dut.g1_tag_q)));
      // a_dn_no_wrap
      assert (dn_ok);
      // a_ram_req_held
      assert (!(live_q && prev_ram_req_q) || (ram_req && (TW'(ram_tag) == prev_ram_tag_q)));
    end
  end

endmodule
