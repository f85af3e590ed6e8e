// idn_sched_cam: block CAM and order matrices of one die engine of the die scheduler.
// Function: in the cycle a command of the die is accepted, compares it with every entry of
//   the die (queued and in flight) and records a dependency on every older entry to the same
//   block with an overlapping plane mask, or on all of them when either is die-wide (reset,
//   read ID, read status, set and get features). The same compare fills the two-plane merge
//   matrix (same kind, read or program, block, page, t and raw, both single-plane on
//   different planes), the age matrix (before: the entries that arrived before each entry)
//   and the reach matrix: the dependency closure (every entry a command waits for directly or
//   through the entries it waits for). An entry that leaves clears its dependency and reach
//   columns; rows never gain bits, so eligibility (a zero row) never goes back. Every row is
//   its own small function of the compare results. Also picks the free entry a new command
//   takes and counts its selected sectors. A copyback's two entries (ins_cb_i) never depend
//   on each other (same tag: the program waits for its read's data instead) and never merge.
// Latency: the matrices of a command inserted in cycle n are visible in n+1.
// Handshakes: none (ins_valid_i is the insert pulse of the die engine).
module idn_sched_cam
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Command insert
    input  logic                               ins_valid_i,
    input  idn_cmd_t                           ins_cmd_i,
    input  logic                               ins_cb_i,     // an entry of a copyback
    output logic     [      EW-1:0]            ins_idx_o,    // free entry the command takes
    output logic     [IDN_SECT_W:0]            ins_cnt_o,    // its selected sectors
    // Entries of the die, and the entries that leave this cycle
    input  sch_ent_t [   N_ENT-1:0]            ent_i,
    input  logic     [   N_ENT-1:0]            freed_i,
    // Matrices: dep[i][j] i waits for j; reach[i][j] i waits for j directly or through other
    // entries; before[i][j] j arrived before i; mrg[i][j] a pair
    output logic     [   N_ENT-1:0][N_ENT-1:0] dep_o,
    output logic     [   N_ENT-1:0][N_ENT-1:0] reach_o,
    output logic     [   N_ENT-1:0][N_ENT-1:0] before_o,
    output logic     [   N_ENT-1:0][N_ENT-1:0] mrg_o
);

  logic [N_ENT-1:0][N_ENT-1:0] dep_q, dep_d;
  logic [N_ENT-1:0][N_ENT-1:0] reach_q, reach_d;
  logic [N_ENT-1:0][N_ENT-1:0] before_q, before_d;
  logic [N_ENT-1:0][N_ENT-1:0] mrg_q, mrg_d;
  logic [N_ENT-1:0] v_vec, ins_dep, ins_mrg, ins_reach;
  logic [EW-1:0] ins_idx;
  logic          ins_full;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      v_vec[i] = ent_i[i].st != ES_FREE;
    end
  end

  idn_lzc #(
      .WIDTH(N_ENT)
  ) u_free_idx (
      .in_i   (~v_vec),
      .cnt_o  (ins_idx),
      .empty_o(ins_full)
  );

  assign ins_idx_o = ins_idx;

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_ins_cnt (
      .in_i (ins_cmd_i.sect_mask),
      .cnt_o(ins_cnt_o)
  );

  // ---------------------------------------------------------------------------------------
  // Compare of the incoming command with every entry
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < N_ENT; j++) begin
      logic same_blk, single, own_cb;
      same_blk = (ent_i[j].block == ins_cmd_i.block);
      single = ($countones(ins_cmd_i.plane_mask) == 1) && ($countones(ent_i[j].plane_mask) == 1);
      // A copyback's program entry never depends on its own read entry (the only entry of
      // the die with its tag: a tag is reused only after its command completed).
      own_cb = ins_cb_i && ent_i[j].cb && (ent_i[j].tag == ins_cmd_i.tag);
      ins_dep[j] = v_vec[j] && !own_cb &&
          (sch_is_barrier(ins_cmd_i.kind) || sch_is_barrier(ent_i[j].kind) ||
           (same_blk && ((ins_cmd_i.plane_mask & ent_i[j].plane_mask) != 2'b00)));
      ins_mrg[j] = v_vec[j] && !ins_cb_i && !ent_i[j].cb && (ent_i[j].kind == ins_cmd_i.kind) &&
                   ((ins_cmd_i.kind == IDN_NOP_READ) || (ins_cmd_i.kind == IDN_NOP_PROGRAM)) &&
                   same_blk && (ent_i[j].page == ins_cmd_i.page) &&
                   (ent_i[j].t == ins_cmd_i.t) && (ent_i[j].raw == ins_cmd_i.raw) && single &&
                   (ent_i[j].plane_mask != ins_cmd_i.plane_mask);
    end
  end

  // Closure of the new row: the entries it depends on and everything they reach. Rows of
  // entries already held are closed, so one level of AND-OR over them is the whole closure.
  always_comb begin
    ins_reach = ins_dep;
    for (int k = 0; k < N_ENT; k++) begin
      ins_reach |= {N_ENT{ins_dep[k]}} & reach_q[k];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Dependency, reach, age and merge matrices, one row per entry. The new command's entry
  // (ins_oh, one-hot, free before the insert) gets a new row and a new column; an entry that
  // leaves clears its dependency and reach columns. A column index is a constant per bit,
  // so every bit is a small fixed function (no variable-indexed writes).
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] ins_oh, ins_col;

  for (genvar i = 0; i < N_ENT; i++) begin : g_ins_oh
    assign ins_oh[i] = ins_idx == EW'(i);
  end

  // Column of the new entry, cleared or set in every other row
  assign ins_col = {N_ENT{ins_valid_i}} & ins_oh;

  for (genvar i = 0; i < N_ENT; i++) begin : g_row
    logic ins_row;  // this entry takes the new command
    assign ins_row = ins_valid_i && ins_oh[i];

    assign dep_d[i] = ins_row ? (ins_dep & ~freed_i & ~ins_oh) : (dep_q[i] & ~freed_i & ~ins_col);
    assign reach_d[i] = ins_row ? (ins_reach & v_vec & ~freed_i & ~ins_oh) :
                                  (reach_q[i] & ~freed_i & ~ins_col);
    assign before_d[i] = ins_row ? (v_vec & ~ins_oh) : (before_q[i] & ~ins_col);
    assign mrg_d[i] = ins_row ? ins_mrg : ((mrg_q[i] & ~ins_col) | (ins_col & {N_ENT{ins_mrg[i]}}));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dep_q <= '0;
      reach_q <= '0;
      before_q <= '0;
      mrg_q <= '0;
    end else begin
      dep_q <= dep_d;
      reach_q <= reach_d;
      before_q <= before_d;
      mrg_q <= mrg_d;
    end
  end

  // Command fields the CAM does not compare. The destination fields are those of a
  // copyback, whose program entry idn_sched inserts with its destination in block, page and
  // t (and kind program), so the CAM compares every entry by the same fields.
  logic unused_cmd;
  assign unused_cmd = ^{ins_cmd_i.die, ins_cmd_i.retry, ins_cmd_i.feat_addr,
                        ins_cmd_i.feat_data, ins_cmd_i.dst_die, ins_cmd_i.dst_block,
                        ins_cmd_i.dst_page, ins_cmd_i.dst_t};

  assign dep_o = dep_q;
  assign reach_o = reach_q;
  assign before_o = before_q;
  assign mrg_o = mrg_q;

`ifndef SYNTHESIS
  // The credit protocol bounds the queued entries; the dispatch rule bounds the rest.
  a_ins_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_valid_i |-> !ins_full);
  // The closure holds every direct dependency.
  for (genvar i = 0; i < N_ENT; i++) begin : g_sva_reach
    a_reach_dep :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (dep_q[i] & ~reach_q[i]) == '0);
  end
`endif

endmodule
