// idn_buf_alloc: slot allocation of the buffer manager: free list, reservations, slot
//   chains, frees and chain releases.
// Function: the free list is a FIFO of slot indices in a two-port RAM, filled with every
//   slot after reset (BUF_SECTORS cycles; nothing is accepted before). A reservation is
//   granted whole: the request at the port waits until the free count holds count slots
//   and, for a program, the program-held count plus count stays within the program quota
//   (ctl quota, limited so that the largest read always fits beside a full quota). A grant
//   pops count slots, one per cycle, linking each behind the previous one in the next-slot
//   table; the response names the first. Frees (N_FREE ports and the release walker) and
//   next-slot lookups (N_NXT ports and the walker) are arbitrated round-robin, one per cycle.
//   A chain release walks a chain, reading each link before its slot is freed.
// Latency: reservation response count + 1 cycles after the grant. Lookup response 2 cycles
//   after the grant. A free is counted in free_count_o 2 cycles after its grant. A release
//   frees a slot about every 4 cycles.
// Handshakes: res_req, res_rsp, nxt_slot, free, rel: valid/ready; nxt_rsp: per-port valid,
//   no ready (one response per accepted lookup, in order); free_count_o and prog_room_o are
//   levels.
module idn_buf_alloc #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter int unsigned N_NXT = 2,
    parameter int unsigned N_FREE = 3
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Reservations
    input  idn_pkg::idn_res_req_t                            res_req_i,
    input  logic                                             res_req_valid_i,
    output logic                                             res_req_ready_o,
    output idn_pkg::idn_res_rsp_t                            res_rsp_o,
    output logic                                             res_rsp_valid_o,
    input  logic                                             res_rsp_ready_i,
    // Next-slot lookups
    input  idn_pkg::idn_slot_t     [              N_NXT-1:0] nxt_slot_i,
    input  logic                   [              N_NXT-1:0] nxt_valid_i,
    output logic                   [              N_NXT-1:0] nxt_ready_o,
    output idn_pkg::idn_slot_t     [              N_NXT-1:0] nxt_rsp_o,
    output logic                   [              N_NXT-1:0] nxt_rsp_valid_o,
    // Frees
    input  idn_pkg::idn_free_req_t [             N_FREE-1:0] free_i,
    input  logic                   [             N_FREE-1:0] free_valid_i,
    output logic                   [             N_FREE-1:0] free_ready_o,
    // Chain releases
    input  idn_pkg::idn_res_rel_t                            rel_i,
    input  logic                                             rel_valid_i,
    output logic                                             rel_ready_o,
    // Control and status
    input  logic                   [idn_pkg::IDN_SLOT_W-1:0] prog_quota_i,
    output logic                   [  idn_pkg::IDN_SLOT_W:0] free_count_o,
    output logic                   [  idn_pkg::IDN_SLOT_W:0] prog_room_o,
    output logic                                             init_done_o
);

  localparam int unsigned N = CFG.BUF_SECTORS;
  localparam int unsigned SIW = $clog2(N);
  localparam int unsigned CNT_W = idn_pkg::IDN_SLOT_W + 1;
  localparam int unsigned REQ_CNT_W = idn_pkg::IDN_SECT_W + 1;
  // The largest read reservation: two planes of a full page.
  localparam int unsigned MAX_RD = CFG.PLANES * idn_pkg::idn_spp(CFG);
  // Internal requester index of the release walker on the free and lookup arbiters.
  localparam int unsigned WF = N_FREE;
  localparam int unsigned WN = N_NXT;

  typedef logic [SIW-1:0] sidx_t;
  typedef logic [CNT_W-1:0] cnt_t;

  if (N < 2) begin : g_check_n
    $fatal(1, "idn_buf_alloc: at least two slots are required");
  end
  // A full program quota must leave room for the largest read reservation, and the quota
  // room must hold a full program page.
  if (N < 2 * MAX_RD) begin : g_check_quota_room
    $fatal(1, "idn_buf_alloc: BUF_SECTORS below two full two-plane pages");
  end

  function automatic sidx_t ptr_inc(sidx_t p);
    return (32'(p) == N - 1) ? '0 : p + sidx_t'(1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Free-list initialization
  // ---------------------------------------------------------------------------------------
  logic  init_q;
  sidx_t init_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_slot_q <= '0;
    end else if (init_q) begin
      init_slot_q <= ptr_inc(init_slot_q);
      if (32'(init_slot_q) == N - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // ---------------------------------------------------------------------------------------
  // Frees: round-robin, one per cycle, registered before the push
  // ---------------------------------------------------------------------------------------
  logic                   [            N_FREE:0] free_gnt;
  logic                   [            N_FREE:0] free_req;
  logic                                          push_v_q;
  logic                                          push_prog_q;
  sidx_t                                         push_slot_q;
  idn_pkg::idn_free_req_t                        free_sel;
  logic                                          w_free_req;
  idn_pkg::idn_free_req_t                        w_free;
  logic                   [$clog2(N_FREE+1)-1:0] free_idx;

  // Every grant is used (the grant is the port's ready), so it is acknowledged at once.
  assign free_req = {w_free_req, free_valid_i} & {(N_FREE + 1) {!init_q}};

  idn_rr_arb #(
      .N(N_FREE + 1)
  ) u_free_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (free_req),
      .gnt_o    (free_gnt),
      .gnt_idx_o(free_idx),
      .ack_i    (1'b1),
      .lock_i   (1'b0)
  );

  assign free_ready_o = free_gnt[N_FREE-1:0];

  always_comb begin
    free_sel = free_gnt[WF] ? w_free : '0;
    for (int i = 0; i < N_FREE; i++) begin
      if (free_gnt[i]) begin
        free_sel |= free_i[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_v_q <= 1'b0;
    end else begin
      push_v_q <= (free_gnt != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_gnt != '0) begin
      push_prog_q <= free_sel.prog;
      push_slot_q <= sidx_t'(free_sel.slot);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Free-list FIFO
  // ---------------------------------------------------------------------------------------
  logic  fl_wr_en;
  sidx_t fl_wr_data;
  sidx_t wr_ptr_q;
  sidx_t rd_ptr_q;
  logic  pop;
  sidx_t pop_data;

  assign fl_wr_en   = init_q || push_v_q;
  assign fl_wr_data = init_q ? init_slot_q : push_slot_q;

  idn_ram_tp #(
      .WIDTH(SIW),
      .DEPTH(N)
  ) u_free_list (
      .clk_i    (clk_i),
      .wr_en_i  (fl_wr_en),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(fl_wr_data),
      .rd_en_i  (pop),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(pop_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (fl_wr_en) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_inc(rd_ptr_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reservation grant: the head request waits until it fits, nothing passes it
  // ---------------------------------------------------------------------------------------
  cnt_t                 free_cnt_q;
  cnt_t                 prog_held_q;
  logic                 busy_q;
  logic [REQ_CNT_W-1:0] pop_left_q;
  logic                 fits_free;
  logic                 fits_quota;
  logic                 res_grant;

  // Program quota in force: the register value, limited to BUF_SECTORS - MAX_RD so that the
  // largest read reservation always finds room beside the slots programs may hold.
  cnt_t                 quota_eff;
  assign quota_eff = (cnt_t'(prog_quota_i) > cnt_t'(N - MAX_RD)) ? cnt_t'(N - MAX_RD) :
                                                                   cnt_t'(prog_quota_i);
  assign prog_room_o = (init_q || (quota_eff <= prog_held_q)) ? '0 : (quota_eff - prog_held_q);

  assign fits_free = free_cnt_q >= cnt_t'(res_req_i.count);
  assign fits_quota = !res_req_i.prog
                      || ((CNT_W + 1)'(prog_held_q) + (CNT_W + 1)'(res_req_i.count)
                          <= (CNT_W + 1)'(quota_eff));
  assign res_req_ready_o = !init_q && !busy_q && fits_free && fits_quota;
  assign res_grant = res_req_valid_i && res_req_ready_o;

  // Pops run from the grant cycle for count cycles.
  assign pop = res_grant || (pop_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_left_q <= '0;
    end else if (res_grant) begin
      pop_left_q <= res_req_i.count - REQ_CNT_W'(1);
    end else if (pop_left_q != '0) begin
      pop_left_q <= pop_left_q - REQ_CNT_W'(1);
    end
  end

  // Free count: pushes add one, a grant takes count at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cnt_q <= '0;
    end else begin
      free_cnt_q <= free_cnt_q + cnt_t'(fl_wr_en)
                    - (res_grant ? cnt_t'(res_req_i.count) : cnt_t'(0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_held_q <= '0;
    end else begin
      prog_held_q <= prog_held_q - cnt_t'(push_v_q && push_prog_q)
                     + ((res_grant && res_req_i.prog) ? cnt_t'(res_req_i.count) : cnt_t'(0));
    end
  end

  // Zero until the free list is complete: a reservation that fits the count reported is
  // granted at once.
  assign free_count_o = init_q ? '0 : free_cnt_q;

  // ---------------------------------------------------------------------------------------
  // Chain build: link each popped slot behind the previous one
  // ---------------------------------------------------------------------------------------
  logic  pop_v_q;
  logic  pop_last_q;
  logic  chain_first_q;
  sidx_t chain_prev_q;
  sidx_t chain_head_q;
  logic  rsp_v_q;
  logic  nt_wr_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_v_q    <= 1'b0;
      pop_last_q <= 1'b0;
    end else begin
      pop_v_q <= pop;
      pop_last_q <= pop && (res_grant ? (res_req_i.count == REQ_CNT_W'(1))
                                      : (pop_left_q == REQ_CNT_W'(1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_first_q <= 1'b1;
    end else if (res_grant) begin
      chain_first_q <= 1'b1;
    end else if (pop_v_q) begin
      chain_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_v_q) begin
      chain_prev_q <= pop_data;
      if (chain_first_q) begin
        chain_head_q <= pop_data;
      end
    end
  end

  assign nt_wr_en = pop_v_q && !chain_first_q;

  // busy from the grant until the response is taken; the response is valid the cycle after
  // the last link was written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      rsp_v_q <= 1'b0;
    end else begin
      if (res_grant) begin
        busy_q <= 1'b1;
      end else if (rsp_v_q && res_rsp_ready_i) begin
        busy_q <= 1'b0;
      end
      if (pop_v_q && pop_last_q) begin
        rsp_v_q <= 1'b1;
      end else if (res_rsp_ready_i) begin
        rsp_v_q <= 1'b0;
      end
    end
  end

  assign res_rsp_valid_o     = rsp_v_q;
  assign res_rsp_o.head_slot = idn_pkg::idn_slot_t'(chain_head_q);

  // ---------------------------------------------------------------------------------------
  // Next-slot table and lookups
  // ---------------------------------------------------------------------------------------
  logic               [            N_NXT:0] nxt_gnt;
  idn_pkg::idn_slot_t                       nxt_sel;
  logic                                     nt_rd_en;
  sidx_t                                    nt_rd_data;
  logic               [            N_NXT:0] nxt_port_q;
  logic               [            N_NXT:0] nxt_v_q;
  sidx_t                                    nxt_data_q;
  logic                                     w_look_req;
  sidx_t                                    w_cur_q;
  logic               [$clog2(N_NXT+1)-1:0] nxt_idx;

  idn_rr_arb #(
      .N(N_NXT + 1)
  ) u_nxt_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ({w_look_req, nxt_valid_i}),
      .gnt_o    (nxt_gnt),
      .gnt_idx_o(nxt_idx),
      .ack_i    (1'b1),
      .lock_i   (1'b0)
  );

  assign nxt_ready_o = nxt_gnt[N_NXT-1:0];
  assign nt_rd_en    = (nxt_gnt != '0);

  always_comb begin
    nxt_sel = nxt_gnt[WN] ? idn_pkg::idn_slot_t'(w_cur_q) : '0;
    for (int i = 0; i < N_NXT; i++) begin
      if (nxt_gnt[i]) begin
        nxt_sel |= nxt_slot_i[i];
      end
    end
  end

  idn_ram_tp #(
      .WIDTH(SIW),
      .DEPTH(N)
  ) u_next_table (
      .clk_i    (clk_i),
      .wr_en_i  (nt_wr_en),
      .wr_addr_i(chain_prev_q),
      .wr_data_i(pop_data),
      .rd_en_i  (nt_rd_en),
      .rd_addr_i(sidx_t'(nxt_sel)),
      .rd_data_o(nt_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_port_q <= '0;
      nxt_v_q    <= '0;
    end else begin
      nxt_port_q <= nxt_gnt;
      nxt_v_q    <= nxt_port_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (nxt_port_q != '0) begin
      nxt_data_q <= nt_rd_data;
    end
  end

  assign nxt_rsp_valid_o = nxt_v_q[N_NXT-1:0];
  for (genvar i = 0; i < N_NXT; i++) begin : g_nxt_rsp
    assign nxt_rsp_o[i] = idn_pkg::idn_slot_t'(nxt_data_q);
  end

  // ---------------------------------------------------------------------------------------
  // Chain release walker: for each slot, read its link (while the slot is still held, so
  // the link cannot have been rewritten), then free the slot; the last slot has no link.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    W_IDLE = 2'd0,
    W_LOOK = 2'd1,  // lookup of the current slot's link requested
    W_WAIT = 2'd2,  // link read, result two cycles after the grant
    W_FREE = 2'd3   // free of the current slot requested
  } walk_e;

  walk_e                 w_st_q;
  logic  [REQ_CNT_W-1:0] w_left_q;
  sidx_t                 w_nxt_q;

  assign rel_ready_o = (w_st_q == W_IDLE) && !init_q;
  assign w_look_req  = w_st_q == W_LOOK;
  assign w_free_req  = w_st_q == W_FREE;
  assign w_free      = '{prog: 1'b0, slot: idn_pkg::idn_slot_t'(w_cur_q)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_st_q   <= W_IDLE;
      w_left_q <= '0;
      w_cur_q  <= '0;
    end else begin
      unique case (w_st_q)
        W_IDLE: begin
          if (rel_valid_i && rel_ready_o) begin
            w_cur_q  <= sidx_t'(rel_i.head_slot);
            w_left_q <= rel_i.count;
            w_st_q   <= (rel_i.count > REQ_CNT_W'(1)) ? W_LOOK : W_FREE;
          end
        end
        W_LOOK:  if (nxt_gnt[WN]) w_st_q <= W_WAIT;
        W_WAIT:  if (nxt_v_q[WN]) w_st_q <= W_FREE;
        W_FREE: begin
          if (free_gnt[WF]) begin
            w_left_q <= w_left_q - REQ_CNT_W'(1);
            w_cur_q <= w_nxt_q;
            w_st_q   <= (w_left_q > REQ_CNT_W'(2)) ? W_LOOK :
                        (w_left_q == REQ_CNT_W'(2)) ? W_FREE : W_IDLE;
          end
        end
        default: w_st_q <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((w_st_q == W_WAIT) && nxt_v_q[WN]) begin
      w_nxt_q <= nxt_data_q;
    end
  end

`ifndef SYNTHESIS
  // Ownership of every slot, for the checks below only: set while in the free list.
  logic [N-1:0] in_list_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_list_q <= '0;
    end else begin
      if (fl_wr_en) begin
        in_list_q[fl_wr_data] <= 1'b1;
      end
      if (pop_v_q) begin
        in_list_q[pop_data] <= 1'b0;
      end
    end
  end

  a_res_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_i && !res_req_ready_o |=> res_req_valid_i && $stable(
      res_req_i
  ))
  else $error("idn_buf_alloc: reservation request dropped or changed while waiting");
  a_rel_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_i && !rel_ready_o |=> rel_valid_i && $stable(
      rel_i
  ))
  else $error("idn_buf_alloc: release request dropped or changed while waiting");
  a_rel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_i |-> (rel_i.count != '0) && (32'(rel_i.count) <= MAX_RD) &&
                    (32'(rel_i.head_slot) < N))
  else $error("idn_buf_alloc: release out of range");
  a_quota_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(prog_held_q) <= N - MAX_RD)
  else $error("idn_buf_alloc: programs hold more than the quota limit");
  a_res_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_i |-> (res_req_i.count != '0) && (32'(res_req_i.count) <= N))
  else $error("idn_buf_alloc: reservation count out of range");
  a_res_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_rsp_valid_o && !res_rsp_ready_i |=> res_rsp_valid_o && $stable(
      res_rsp_o
  ))
  else $error("idn_buf_alloc: reservation response not held");
  a_free_cnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_cnt_q) <= N)
  else $error("idn_buf_alloc: free count above the slot count (double free)");
  a_prog_held_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(push_v_q && push_prog_q && (prog_held_q == '0)))
  else $error("idn_buf_alloc: program slot freed with no program slot held");
  a_pop_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_v_q |-> in_list_q[pop_data])
  else $error("idn_buf_alloc: popped slot %0d that is not in the free list", pop_data);
  a_push_not_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_v_q |-> !in_list_q[push_slot_q])
  else $error("idn_buf_alloc: slot %0d freed twice", push_slot_q);
  // Reference counts, for the checks below only: slots reserved and not yet freed (all and
  // programs), the frees granted in the last cycle (the release walker's included), the
  // reservation in progress (its count, cycles since the grant up to the count, pops still to
  // issue).
  cnt_t                 sva_out_q;
  cnt_t                 sva_out_prog_q;
  logic                 sva_prev_free_q;
  logic                 sva_prev_free_prog_q;
  logic                 sva_busy_q;
  logic [REQ_CNT_W-1:0] sva_cnt_q;
  logic [REQ_CNT_W-1:0] sva_issue_q;
  logic [REQ_CNT_W+1:0] sva_age_q;
  logic                 sva_free_any;
  logic                 sva_fits;
  cnt_t                 sva_due;
  cnt_t                 sva_ptr_occ;
  assign sva_free_any = free_gnt != '0;
  assign sva_fits = (cnt_t'(res_req_i.count) <= cnt_t'(N) - sva_out_q - cnt_t'(sva_prev_free_q))
                    && (!res_req_i.prog
                        || ((CNT_W + 1)'(sva_out_prog_q) + (CNT_W + 1)'(sva_prev_free_prog_q)
                            + (CNT_W + 1)'(res_req_i.count) <= (CNT_W + 1)'(quota_eff)));
  assign sva_due = free_cnt_q + (sva_busy_q ? cnt_t'(sva_issue_q) : '0);
  assign sva_ptr_occ = (wr_ptr_q >= rd_ptr_q) ? cnt_t'(sidx_t'(wr_ptr_q - rd_ptr_q)) :
                                                cnt_t'(N) + cnt_t'(wr_ptr_q) - cnt_t'(rd_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_out_q            <= '0;
      sva_out_prog_q       <= '0;
      sva_prev_free_q      <= 1'b0;
      sva_prev_free_prog_q <= 1'b0;
      sva_busy_q           <= 1'b0;
      sva_cnt_q            <= '0;
      sva_issue_q          <= '0;
      sva_age_q            <= '0;
    end else begin
      sva_out_q <= sva_out_q + (res_grant ? cnt_t'(res_req_i.count) : '0) - cnt_t'(sva_free_any);
      sva_out_prog_q <= sva_out_prog_q + ((res_grant && res_req_i.prog) ?
                                          cnt_t'(res_req_i.count) : '0)
                        - cnt_t'(sva_free_any && free_sel.prog);
      sva_prev_free_q <= sva_free_any;
      sva_prev_free_prog_q <= sva_free_any && free_sel.prog;
      if (res_grant) begin
        sva_busy_q  <= 1'b1;
        sva_cnt_q   <= res_req_i.count;
        sva_issue_q <= res_req_i.count - REQ_CNT_W'(1);
        sva_age_q   <= '0;
      end else begin
        if (rsp_v_q && res_rsp_ready_i) sva_busy_q <= 1'b0;
        if (sva_busy_q && (sva_age_q < (REQ_CNT_W + 2)'(sva_cnt_q))) begin
          sva_age_q <= sva_age_q + 1'b1;
        end
        if (pop) sva_issue_q <= sva_issue_q - REQ_CNT_W'(1);
      end
    end
  end

  // The free count is conserved: every slot is free, reserved, or freed in the last cycle
  // (not yet counted); the program-held count likewise.
  a_free_cnt_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_q |-> free_cnt_q == cnt_t'(N) - sva_out_q - cnt_t'(sva_prev_free_q));
  a_prog_held_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_held_q == sva_out_prog_q + cnt_t'(sva_prev_free_prog_q));
  // All or nothing, in arrival order: the request at the port is granted exactly when it
  // fits (initialized, no reservation in progress, count within the free slots and, for a
  // program, within the quota in force), so a fitting head is never held.
  a_res_grant_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_i |-> res_req_ready_o == (!init_q && !sva_busy_q && sva_fits));
  // count pops, one per cycle from the grant; the response count + 1 cycles after it.
  a_res_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop == (res_grant || (sva_busy_q && (sva_issue_q != '0))));
  a_res_rsp_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_rsp_valid_o == (sva_busy_q && (sva_age_q >= (REQ_CNT_W + 2)'(sva_cnt_q))));
  // The free-list pointers span the free count plus the pops still to issue; the RAM never
  // reads the word it writes.
  a_list_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sva_due == cnt_t'(N)) ? (wr_ptr_q == rd_ptr_q) : (sva_ptr_occ == sva_due));
  a_fl_no_collide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pop && fl_wr_en && (rd_ptr_q == wr_ptr_q)));

  for (genvar i = 0; i < N_FREE; i++) begin : g_sva_free
    a_free_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i[i] && !free_ready_o[i] |=> free_valid_i[i] && $stable(
        free_i[i]
    ))
    else $error("idn_buf_alloc: free port %0d dropped or changed a request", i);
    a_free_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i[i] |-> 32'(free_i[i].slot) < N)
    else $error("idn_buf_alloc: free port %0d slot out of range", i);
  end
  for (genvar i = 0; i < N_NXT; i++) begin : g_sva_nxt
    a_nxt_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      nxt_valid_i[i] && !nxt_ready_o[i]
      |=> nxt_valid_i[i] && $stable(
        nxt_slot_i[i]
    ))
    else $error("idn_buf_alloc: lookup port %0d dropped or changed a request", i);
    a_nxt_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      nxt_valid_i[i] |-> 32'(nxt_slot_i[i]) < N)
    else $error("idn_buf_alloc: lookup port %0d slot out of range", i);
  end
`endif

endmodule
