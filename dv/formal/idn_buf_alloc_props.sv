// idn_buf_alloc_props: formal wrapper of idn_buf_alloc (reservations, free list, frees).
// Function: a small configuration (BUF_SECTORS slots, MAX_RD = PLANES x sectors per page,
//   else the boot configuration), two free ports, lookups and releases idle (not covered),
//   free requests, response ready and quota under the allocator's rules, assumed here and
//   asserted there: a waiting request or free holds its value (a_res_req_stable,
//   a_free_stable), counts 1..BUF_SECTORS (a_res_count_range); a free names a held slot
//   (SLOT_ENV: one given by a reservation whose response was taken, not yet freed, one port
//   at a time, prog as reserved; else any index, no more frees than slots held). Against
//   reference counts, one-expression assertions as in idn_buf_alloc: the free and
//   program-held counts conserved (a_free_cnt_conserved, a_prog_held_conserved); the
//   request granted exactly when it fits, so all its slots are free and a fitting head is
//   never held (a_res_grant_fits); count pops, one per cycle, and the response count + 1
//   cycles after the grant (a_res_pops, a_res_rsp_time); the free-list pointers span the
//   free count plus the pops due (a_list_conserved) and the RAM never reads the word it
//   writes (a_fl_no_collide); nothing accepted before initialization (a_init); the quota
//   room (a_quota_room). SLOT_ENV, against a bitmap of the slots in the free list: every
//   popped slot is in it (a_pop_owned), the response names the first popped (a_rsp_head),
//   the bitmap holds the free count plus the pops due.
// Latency, handshakes: none (verification only).
module idn_buf_alloc_props
  import idn_pkg::*;
#(
    parameter int unsigned SLOTS    = 4,
    parameter int unsigned PLANES   = 1,
    parameter int unsigned SPP      = 2,
    // 1: the environment frees the very slots it was given and only the slot checks run; 0:
    //   it frees any slot index, as many as it holds, and the count and pointer checks run
    //   (the RAM contents then do not matter; this environment includes the other one)
    parameter bit          SLOT_ENV = 1'b0
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input idn_res_req_t                   res_req_i,
    input logic                           res_req_valid_i,
    input logic                           res_rsp_ready_i,
    input idn_free_req_t [           1:0] free_i,
    input logic          [           1:0] free_valid_i,
    input logic          [IDN_SLOT_W-1:0] prog_quota_i
);

  function automatic idn_cfg_t small_cfg();
    idn_cfg_t c;
    c             = IDN_CFG_BOOT;
    c.BUF_SECTORS = SLOTS;
    c.PLANES      = PLANES;
    c.PAGE_BYTES  = SPP * c.SECTOR_BYTES;
    return c;
  endfunction

  localparam idn_cfg_t CFG = small_cfg();
  localparam int unsigned N = SLOTS;
  localparam int unsigned MAX_RD = PLANES * SPP;
  localparam int unsigned SIW = $clog2(N);
  localparam int unsigned CW = IDN_SLOT_W + 1;
  localparam int unsigned NF = 2;

  idn_res_rsp_t          res_rsp;
  logic                  res_rsp_valid;
  logic                  res_req_ready;
  logic         [NF-1:0] free_ready;
  logic         [CW-1:0] free_count;
  logic         [CW-1:0] prog_room;
  logic                  init_done;
  idn_slot_t    [   0:0] nxt_rsp;
  logic         [   0:0] nxt_rsp_valid;
  logic         [   0:0] nxt_ready;
  logic                  rel_ready;

  idn_buf_alloc #(
      .CFG   (CFG),
      .N_NXT (1),
      .N_FREE(NF)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .res_req_i      (res_req_i),
      .res_req_valid_i(res_req_valid_i),
      .res_req_ready_o(res_req_ready),
      .res_rsp_o      (res_rsp),
      .res_rsp_valid_o(res_rsp_valid),
      .res_rsp_ready_i(res_rsp_ready_i),
      .nxt_slot_i     ('0),
      .nxt_valid_i    (1'b0),
      .nxt_ready_o    (nxt_ready),
      .nxt_rsp_o      (nxt_rsp),
      .nxt_rsp_valid_o(nxt_rsp_valid),
      .free_i         (free_i),
      .free_valid_i   (free_valid_i),
      .free_ready_o   (free_ready),
      .rel_i          ('0),
      .rel_valid_i    (1'b0),
      .rel_ready_o    (rel_ready),
      .prog_quota_i   (prog_quota_i),
      .free_count_o   (free_count),
      .prog_room_o    (prog_room),
      .init_done_o    (init_done)
  );

  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;

  // ---------------------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------------------
  logic          grant;
  logic          rsp_take;
  logic [NF-1:0] acc;  // free accepted per port
  logic [CW-1:0] acc_n;
  logic [CW-1:0] acc_prog_n;
  logic [CW-1:0] quota_eff;

  assign grant    = res_req_valid_i && res_req_ready;
  assign rsp_take = res_rsp_valid && res_rsp_ready_i;
  assign acc      = free_valid_i & free_ready;
  always @(*) begin
    acc_n      = '0;
    acc_prog_n = '0;
    for (int p = 0; p < NF; p++) begin
      acc_n += CW'(acc[p]);
      acc_prog_n += CW'(acc[p] && free_i[p].prog);
    end
  end
  assign quota_eff = (CW'(prog_quota_i) > CW'(N - MAX_RD)) ? CW'(N - MAX_RD) : CW'(prog_quota_i);

  logic [ CW-1:0] out_q;  // slots reserved and not yet freed
  logic [ CW-1:0] out_prog_q;
  logic [ CW-1:0] prev_acc_q;  // frees accepted in the last cycle
  logic [ CW-1:0] prev_acc_prog_q;
  logic           busy_q;  // a reservation granted, its response not yet taken
  logic [ CW-1:0] left_q;  // pops still due
  logic [ CW+1:0] age_q;  // cycles since the grant
  logic [ CW-1:0] cnt_q;  // its count
  logic           cnt_prog_q;
  logic           first_q;  // the next pop is the first of the chain
  logic [SIW-1:0] head_q;
  logic [  N-1:0] in_list_q;  // slot in the free list
  logic [  N-1:0] chain_q;  // popped for the reservation in progress
  logic [  N-1:0] held_q;  // held by the environment (response taken)
  logic [  N-1:0] prog_of_q;  // held slot reserved by a program
  logic [ CW-1:0] held_n_q;  // slots held by the environment
  logic [ CW-1:0] held_prog_n_q;
  logic [ CW-1:0] issue_q;  // pops not yet issued to the free-list RAM

  logic           pop_v;
  logic [SIW-1:0] pop_slot;
  logic           push_v;
  logic [SIW-1:0] push_slot;
  assign pop_v     = u_dut.pop_v_q;
  assign pop_slot  = u_dut.pop_data;
  assign push_v    = u_dut.fl_wr_en;
  assign push_slot = u_dut.fl_wr_data;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q           <= '0;
      out_prog_q      <= '0;
      prev_acc_q      <= '0;
      prev_acc_prog_q <= '0;
      busy_q          <= 1'b0;
      left_q          <= '0;
      age_q           <= '0;
      cnt_q           <= '0;
      cnt_prog_q      <= 1'b0;
      first_q         <= 1'b0;
      head_q          <= '0;
      in_list_q       <= '0;
      chain_q         <= '0;
      held_q          <= '0;
      prog_of_q       <= '0;
      held_n_q        <= '0;
      held_prog_n_q   <= '0;
      issue_q         <= '0;
    end else begin
      if (grant) begin
        issue_q <= CW'(res_req_i.count) - CW'(1);
      end else if (u_dut.pop) begin
        issue_q <= issue_q - CW'(1);
      end
      held_n_q <= held_n_q + (rsp_take ? cnt_q : '0) - acc_n;
      held_prog_n_q <= held_prog_n_q + ((rsp_take && cnt_prog_q) ? cnt_q : '0) - acc_prog_n;
      out_q <= out_q + (grant ? CW'(res_req_i.count) : '0) - acc_n;
      out_prog_q      <= out_prog_q + ((grant && res_req_i.prog) ? CW'(res_req_i.count) : '0)
                         - acc_prog_n;
      prev_acc_q <= acc_n;
      prev_acc_prog_q <= acc_prog_n;
      if (grant) begin
        busy_q     <= 1'b1;
        left_q     <= CW'(res_req_i.count);
        age_q      <= '0;
        cnt_q      <= CW'(res_req_i.count);
        cnt_prog_q <= res_req_i.prog;
        first_q    <= 1'b1;
      end else begin
        if (rsp_take) busy_q <= 1'b0;
        if (busy_q && (age_q < (CW + 2)'(cnt_q))) age_q <= age_q + (CW + 2)'(1);
        if (pop_v) begin
          left_q  <= left_q - CW'(1);
          first_q <= 1'b0;
        end
      end
      if (pop_v && first_q) head_q <= pop_slot;
      if (push_v) in_list_q[push_slot] <= 1'b1;
      if (pop_v) begin
        in_list_q[pop_slot] <= 1'b0;
        chain_q[pop_slot]   <= 1'b1;
      end
      if (rsp_take) begin
        held_q    <= held_q | chain_q;
        prog_of_q <= (prog_of_q & ~chain_q) | (cnt_prog_q ? chain_q : '0);
        chain_q   <= '0;
      end
      for (int p = 0; p < NF; p++) begin
        if (acc[p]) held_q[free_i[p].slot[SIW-1:0]] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------
  logic                   live_q;
  logic                   prev_req_wait_q;
  idn_res_req_t           prev_req_q;
  logic          [NF-1:0] prev_free_wait_q;
  idn_free_req_t [NF-1:0] prev_free_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q           <= 1'b0;
      prev_req_wait_q  <= 1'b0;
      prev_req_q       <= '0;
      prev_free_wait_q <= '0;
      prev_free_q      <= '0;
    end else begin
      live_q           <= 1'b1;
      prev_req_wait_q  <= res_req_valid_i && !res_req_ready;
      prev_req_q       <= res_req_i;
      prev_free_wait_q <= free_valid_i & ~free_ready;
      prev_free_q      <= free_i;
    end
  end

  always @(*) begin
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      // a_res_req_stable, a_res_count_range
      if (live_q && prev_req_wait_q) assume (res_req_valid_i && (res_req_i == prev_req_q));
      if (res_req_valid_i) assume ((res_req_i.count != '0) && (32'(res_req_i.count) <= N));
      for (int p = 0; p < NF; p++) begin
        // a_free_stable
        if (live_q && prev_free_wait_q[p]) begin
          assume (free_valid_i[p] && (free_i[p] == prev_free_q[p]));
        end
        // A held slot, its prog bit as reserved, one port at a time
        if (free_valid_i[p]) begin
          assume (32'(free_i[p].slot) < N);
          if (SLOT_ENV) begin
            assume (held_q[free_i[p].slot[SIW-1:0]]);
            assume (free_i[p].prog == prog_of_q[free_i[p].slot[SIW-1:0]]);
          end
        end
      end
      if (SLOT_ENV) begin
        assume (!(free_valid_i[0] && free_valid_i[1] && (free_i[0].slot == free_i[1].slot)));
      end else begin
        // No more frees at the ports than slots held, and program frees likewise
        assume (CW'(free_valid_i[0]) + CW'(free_valid_i[1]) <= held_n_q);
        assume (CW'(free_valid_i[0] && free_i[0].prog) + CW'(free_valid_i[1] && free_i[1].prog)
                <= held_prog_n_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------
  logic [CW-1:0] n_due;  // entries between the free-list pointers
  logic [CW-1:0] n_ptr;
  assign n_due = u_dut.free_cnt_q + (busy_q ? issue_q : '0);
  assign n_ptr = (u_dut.wr_ptr_q >= u_dut.rd_ptr_q) ?
      CW'(u_dut.wr_ptr_q - u_dut.rd_ptr_q) :
      CW'(N) + CW'(u_dut.wr_ptr_q) - CW'(u_dut.rd_ptr_q);
  logic [CW-1:0] n_list;
  logic [CW-1:0] n_free_ref;
  logic          fits;
  always @(*) begin
    n_list = '0;
    for (int s = 0; s < N; s++) n_list += CW'(in_list_q[s]);
  end
  assign n_free_ref = CW'(N) - out_q - prev_acc_q;
  assign fits = (CW'(res_req_i.count) <= n_free_ref) &&
                (!res_req_i.prog ||
                 ((CW + 1)'(out_prog_q + prev_acc_prog_q) + (CW + 1)'(res_req_i.count)
                  <= (CW + 1)'(quota_eff)));

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // The count and pointer checks run with the wider environment only: it includes every
      // behaviour of the slot environment, so they hold there too.
      if (!SLOT_ENV) begin
        // a_init
        assert (init_done || (!res_req_ready && (free_ready == '0) && (out_q == '0)));
        assert (!init_done || (free_count == u_dut.free_cnt_q));
        // a_free_cnt_conserved, a_prog_held_conserved
        assert (!init_done || (u_dut.free_cnt_q == n_free_ref));
        assert (u_dut.prog_held_q == out_prog_q + prev_acc_prog_q);
        // a_res_grant_fits
        assert (!res_req_valid_i || (res_req_ready == (init_done && !busy_q && fits)));
        // a_res_rsp_time: the response count + 1 cycles after the grant, one per grant
        assert (res_rsp_valid == (busy_q && (age_q >= (CW + 2)'(cnt_q))));
        assert (!pop_v || (busy_q && (left_q != '0)));
        assert (!(busy_q && (age_q >= (CW + 2)'(cnt_q))) || (left_q == '0));
        // The pops: one per cycle from the grant, count in all
        assert (u_dut.pop == (grant || (busy_q && (issue_q != '0))));
        // a_list_conserved: the free-list pointers hold the free count plus the pops due
        assert ((n_due == CW'(N)) ? (u_dut.wr_ptr_q == u_dut.rd_ptr_q) : (n_ptr == n_due));
        // a_fl_no_collide
        assert (!(u_dut.pop && u_dut.fl_wr_en && (u_dut.rd_ptr_q == u_dut.wr_ptr_q)));
      end
      if (SLOT_ENV) begin
        // a_pop_owned
        assert (!pop_v || in_list_q[pop_slot]);
        // a_rsp_head
        assert (!res_rsp_valid || (res_rsp.head_slot == idn_slot_t'(head_q)));
        // a_list_conserved, slot by slot
        assert (!init_done || (n_list == u_dut.free_cnt_q + (busy_q ? left_q : '0)));
      end
      // a_quota_room
      assert (32'(u_dut.prog_held_q) <= N - MAX_RD);
    end
  end

endmodule
