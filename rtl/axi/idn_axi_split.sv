// idn_axi_split: request arbiter, burst splitter and ID pool of one AXI address channel.
// Function: round-robin among N memory clients (mem_req_t); the accepted request is split
//   into INCR bursts of full bus width that never cross a 4 KiB boundary and carry at most
//   256 beats. Each burst takes the lowest free ID of a pool of NID IDs (0..NID-1) and is
//   reported on iss_* (ID, client, context, beat offset within the request, beats, first
//   and last burst of the request, beats of the request not yet issued, user field given
//   at acceptance) in the cycle its
//   address enters the output register. free_* returns an ID to the pool.
// Latency: request accept to address valid 2 cycles; one address per cycle sustained.
// Handshakes: req valid/ready per client (ready may depend on valid); the address output
//   is registered valid/ready; iss_* and acc_o are pulses; free_valid_i is a pulse naming
//   an ID that is outstanding. user_ok_i must be high for a request to be accepted.
module idn_axi_split #(
    parameter  idn_pkg::idn_cfg_t CFG    = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               req_t  = logic,
    parameter  int unsigned       N      = 2,
    parameter  int unsigned       NID    = 32,
    parameter  int unsigned       USER_W = 1,
    localparam int unsigned       CLI_W  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned       IDW    = CFG.AXI_IDW,
    localparam int unsigned       BW     = idn_pkg::IDN_MBEATS_W
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Memory clients
    input  req_t [                  N-1:0] req_i,
    input  logic [                  N-1:0] req_valid_i,
    output logic [                  N-1:0] req_ready_o,
    // Acceptance: user field of the accepted request, accept allowed, accept pulse
    input  logic [             USER_W-1:0] user_i,
    input  logic                           user_ok_i,
    output logic                           acc_o,
    // Burst issue gate (e.g. room in the write-order queue) and issue report
    input  logic                           iss_en_i,
    output logic                           iss_o,
    output logic [                IDW-1:0] iss_id_o,
    output logic [              CLI_W-1:0] iss_cli_o,
    output logic [idn_pkg::IDN_MCTX_W-1:0] iss_ctx_o,
    output logic [                 BW-1:0] iss_off_o,
    output logic [                 BW-1:0] iss_beats_o,
    output logic [                 BW-1:0] iss_rem_o,
    output logic                           iss_first_o,
    output logic                           iss_last_o,
    output logic [             USER_W-1:0] iss_user_o,
    // ID return
    input  logic                           free_valid_i,
    input  logic [                IDW-1:0] free_id_i,
    // Address channel (registered)
    output logic [                IDW-1:0] ax_id_o,
    output logic [         CFG.AXI_AW-1:0] ax_addr_o,
    output logic [                    7:0] ax_len_o,
    output logic                           ax_valid_o,
    input  logic                           ax_ready_i
);

  localparam int unsigned AW = CFG.AXI_AW;
  localparam int unsigned BPB = CFG.AXI_DW / 8;  // bytes per beat
  localparam int unsigned LOG_BPB = $clog2(BPB);
  localparam int unsigned PAGE_LSB = $clog2(idn_pkg::IDN_AXI_4K);  // 12
  localparam int unsigned BEATS_4K = idn_pkg::IDN_AXI_4K / BPB;
  localparam int unsigned IDX_W = PAGE_LSB - LOG_BPB;  // beat index in a page
  localparam logic [BW-1:0] BURST_MAX = BW'(idn_pkg::IDN_AXI_BURST_MAX);
  localparam int unsigned CNT_W = $clog2(NID + 1);

  if ((NID < 1) || (NID > (1 << IDW))) begin : g_check_nid
    $fatal(1, "idn_axi_split: NID must be 1..2^AXI_IDW");
  end
  if ((BEATS_4K > (1 << BW) - 1) || (LOG_BPB >= PAGE_LSB)) begin : g_check_width
    $fatal(1, "idn_axi_split: bus width and beat count width do not fit a 4 KiB page");
  end

  // ---------------------------------------------------------------------------------------
  // Current request: the rest of the accepted request that has not been issued yet
  // ---------------------------------------------------------------------------------------
  logic                                 cur_valid_q;
  logic [                       AW-1:0] cur_addr_q;
  logic [                       BW-1:0] cur_rem_q;  // beats not yet issued
  logic [                       BW-1:0] cur_off_q;  // beats already issued
  logic [      idn_pkg::IDN_MCTX_W-1:0] cur_ctx_q;
  logic [                    CLI_W-1:0] cur_cli_q;
  logic [                   USER_W-1:0] cur_user_q;

  // Burst size of the next issue
  logic [                       BW-1:0] to_4k;  // beats up to the next 4 KiB boundary
  logic [                       BW-1:0] burst;
  logic                                 burst_hits_4k;
  logic                                 burst_last;
  logic [                       AW-1:0] next_addr;
  logic [              AW-PAGE_LSB-1:0] next_page;
  logic [                 PAGE_LSB-1:0] next_low;

  // ID pool
  logic [                      NID-1:0] free_q;
  logic [$clog2(NID > 1 ? NID : 2)-1:0] free_idx;
  logic                                 pool_empty;
  logic [                    CNT_W-1:0] out_cnt_q;

  // Arbiter and handshakes
  logic [                        N-1:0] gnt;
  logic [                    CLI_W-1:0] gnt_idx;
  logic                                 ax_free;
  logic                                 issue;
  logic                                 can_load;
  logic                                 accept;
  req_t                                 acc_req;

  always_comb begin
    to_4k = BW'(BEATS_4K) - BW'(cur_addr_q[PAGE_LSB-1:LOG_BPB]);
    burst = cur_rem_q;
    if (to_4k < burst) begin
      burst = to_4k;
    end
    if (BURST_MAX < burst) begin
      burst = BURST_MAX;
    end
    burst_hits_4k = (burst == to_4k);
    burst_last    = (burst == cur_rem_q);
  end

  // The next address either starts the next 4 KiB page or stays inside the current one
  // (the page increment does not depend on the burst size, so it runs in parallel).
  always_comb begin
    next_page = cur_addr_q[AW-1:PAGE_LSB] + (AW - PAGE_LSB)'(burst_hits_4k);
    next_low  = burst_hits_4k ? '0 :
        cur_addr_q[PAGE_LSB-1:0] + (PAGE_LSB'(burst[IDX_W-1:0]) << LOG_BPB);
    next_addr = {next_page, next_low};
  end

  // ---------------------------------------------------------------------------------------
  // ID pool: a free bit per ID; the lowest free ID is taken
  // ---------------------------------------------------------------------------------------
  idn_lzc #(
      .WIDTH       (NID > 1 ? NID : 2),
      .MODE_LEADING(1'b0)
  ) u_free_ffs (
      .in_i   ((NID > 1 ? NID : 2)'(free_q)),
      .cnt_o  (free_idx),
      .empty_o(pool_empty)
  );

  assign ax_free  = !ax_valid_o || ax_ready_i;
  assign issue    = cur_valid_q && !pool_empty && ax_free && iss_en_i;
  assign can_load = (!cur_valid_q || (issue && burst_last)) && user_ok_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= '1;
      out_cnt_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NID; i++) begin
        if (issue && (32'(free_idx) == i)) begin
          free_q[i] <= 1'b0;
        end else if (free_valid_i && (32'(free_id_i) == i)) begin
          free_q[i] <= 1'b1;
        end
      end
      if (issue != free_valid_i) begin
        out_cnt_q <= issue ? out_cnt_q + CNT_W'(1) : out_cnt_q - CNT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Client arbitration: round robin, one request per grant
  // ---------------------------------------------------------------------------------------
  idn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid_i & {N{can_load}}),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (accept),
      .lock_i   (1'b0)
  );

  assign accept      = can_load && (gnt != '0);
  assign req_ready_o = gnt & {N{can_load}};
  assign acc_req     = req_i[gnt_idx];
  assign acc_o       = accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (accept) begin
      cur_valid_q <= 1'b1;
    end else if (issue && burst_last) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cur_addr_q <= acc_req.addr;
      cur_rem_q  <= acc_req.beats;
      cur_off_q  <= '0;
      cur_ctx_q  <= acc_req.ctx;
      cur_cli_q  <= gnt_idx;
      cur_user_q <= user_i;
    end else if (issue) begin
      cur_addr_q <= next_addr;
      cur_rem_q  <= cur_rem_q - burst;
      cur_off_q  <= cur_off_q + burst;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Address output register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ax_valid_o <= 1'b0;
    end else if (ax_free) begin
      ax_valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ax_id_o   <= IDW'(free_idx);
      ax_addr_o <= cur_addr_q;
      ax_len_o  <= 8'(burst - BW'(1));
    end
  end

  assign iss_o       = issue;
  assign iss_id_o    = IDW'(free_idx);
  assign iss_cli_o   = cur_cli_q;
  assign iss_ctx_o   = cur_ctx_q;
  assign iss_off_o   = cur_off_q;
  assign iss_beats_o = burst;
  assign iss_rem_o   = cur_rem_q;
  assign iss_first_o = (cur_off_q == '0);
  assign iss_last_o  = burst_last;
  assign iss_user_o  = cur_user_q;

`ifndef SYNTHESIS
  // Client requests: bus aligned, 1 .. 4 KiB worth of beats, held until accepted.
  for (genvar c = 0; c < N; c++) begin : g_req_chk
    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[c] && !req_ready_o[c] |=> req_valid_i[c] && $stable(
        req_i[c]
    ));
    a_req_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[c] |-> (req_i[c].beats != '0) && (req_i[c].beats <= BW'(BEATS_4K)));
    a_req_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[c] |-> (req_i[c].addr[LOG_BPB-1:0] == '0));
  end
  a_ax_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ax_valid_o && !ax_ready_i |=>
      ax_valid_o && $stable(
      ax_id_o
  ) && $stable(
      ax_addr_o
  ) && $stable(
      ax_len_o
  ));
  // A burst never crosses 4 KiB and never exceeds 256 beats.
  a_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> (32'(cur_addr_q[PAGE_LSB-1:0]) + 32'(burst) * BPB <= idn_pkg::IDN_AXI_4K));
  a_burst_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> (burst != '0) && (burst <= BURST_MAX));
  // No ID is issued while outstanding, none is freed twice.
  a_id_free_on_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> free_q[free_idx]);
  logic [(1 << IDW)-1:0] free_ext;
  assign free_ext = (1 << IDW)'(free_q);
  a_id_busy_on_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_i |-> (32'(free_id_i) < NID) && !free_ext[free_id_i]);
  a_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cnt_q <= CNT_W'(NID));
  a_req_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o));
`endif

endmodule
