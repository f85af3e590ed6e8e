// idn_buf_alloc: slot allocation of the buffer manager: free list, reservations, slot
//   chains and frees.
// Function: the free list is a FIFO of slot indices in a two-port RAM. After reset a counter
//   pushes slots 0..BUF_SECTORS-1 (BUF_SECTORS cycles; no reservation or free is accepted
//   before). A reservation is granted whole, in arrival order: the request at the port waits
//   (ready low) until the free count holds count slots and, for a program, the slots held by
//   programs plus count stay within ctl_i.prog_quota, so no later request passes it. A grant
//   pops count slots, one per cycle, and links each to the previous one in the next-slot
//   table; the response names the first. Frees from N_FREE ports are arbitrated round-robin,
//   one per cycle, and pushed back. Next-slot lookups from N_NXT ports are arbitrated
//   round-robin, one per cycle.
// Latency: reservation response count + 1 cycles after the grant (the chain is complete in
//   the table when the response is valid). Lookup response 2 cycles after the grant. A free
//   is counted in free_count_o 2 cycles after its grant.
// Handshakes: res_req, res_rsp, nxt_slot, free: valid/ready; nxt_rsp: per-port valid, no
//   ready (one response per accepted lookup, in order).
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
    // Control and status
    input  logic                   [idn_pkg::IDN_SLOT_W-1:0] prog_quota_i,
    output logic                   [  idn_pkg::IDN_SLOT_W:0] free_count_o,
    output logic                                             init_done_o
);

  localparam int unsigned N = CFG.BUF_SECTORS;
  localparam int unsigned SIW = $clog2(N);
  localparam int unsigned CNT_W = idn_pkg::IDN_SLOT_W + 1;
  localparam int unsigned REQ_CNT_W = idn_pkg::IDN_SECT_W + 1;

  typedef logic [SIW-1:0] sidx_t;
  typedef logic [CNT_W-1:0] cnt_t;

  if (N < 2) begin : g_check_n
    $fatal(1, "idn_buf_alloc: at least two slots are required");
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
  logic                   [N_FREE-1:0] free_gnt;
  logic                                push_v_q;
  logic                                push_prog_q;
  sidx_t                               push_slot_q;
  idn_pkg::idn_free_req_t              free_sel;

  idn_buf_rr_arb #(
      .N(N_FREE)
  ) u_free_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (free_valid_i & {N_FREE{!init_q}}),
      .adv_i (1'b1),
      .gnt_o (free_gnt)
  );

  assign free_ready_o = free_gnt;

  always_comb begin
    free_sel = '0;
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

  assign fits_free = free_cnt_q >= cnt_t'(res_req_i.count);
  assign fits_quota = !res_req_i.prog
                      || ((CNT_W + 1)'(prog_held_q) + (CNT_W + 1)'(res_req_i.count)
                          <= (CNT_W + 1)'(prog_quota_i));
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

  assign free_count_o = free_cnt_q;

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
  logic               [N_NXT-1:0] nxt_gnt;
  idn_pkg::idn_slot_t             nxt_sel;
  logic                           nt_rd_en;
  sidx_t                          nt_rd_data;
  logic               [N_NXT-1:0] nxt_port_q;
  logic               [N_NXT-1:0] nxt_v_q;
  sidx_t                          nxt_data_q;

  idn_buf_rr_arb #(
      .N(N_NXT)
  ) u_nxt_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (nxt_valid_i),
      .adv_i (1'b1),
      .gnt_o (nxt_gnt)
  );

  assign nxt_ready_o = nxt_gnt;
  assign nt_rd_en    = (nxt_gnt != '0);

  always_comb begin
    nxt_sel = '0;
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

  assign nxt_rsp_valid_o = nxt_v_q;
  for (genvar i = 0; i < N_NXT; i++) begin : g_nxt_rsp
    assign nxt_rsp_o[i] = idn_pkg::idn_slot_t'(nxt_data_q);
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
