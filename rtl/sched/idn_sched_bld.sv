// idn_sched_bld: channel arbitration and operation builder of the die scheduler.
// Function: round-robin over the dies whose channel output register is free; within a
//   channel, a die offering a read goes before dies offering other operations. The chosen
//   candidate is taken from its die, completed from the command store (sector masks and
//   feature bytes of one or both tags: one or two reads of the store) and written into the
//   channel's output register. A channel's acceptance is passed back to the die as issued.
// Latency: take to op_valid_o 4 cycles (one store read), 5 (merged, two reads), 2 (none).
//   One operation is built at a time.
// Handshakes: cand_valid_i/cand_take_o (a take pulse in the grant cycle); command store
//   read port ram_req_o/ram_gnt_i with data the cycle after the grant; op_o valid/ready;
//   cancel_o a pulse when a build is dropped by its channel's timeout (before op_o).
module idn_sched_bld
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH,
    localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Candidates of the dies
    input  logic      [  NUM_DIES-1:0] cand_valid_i,
    input  logic      [  NUM_DIES-1:0] cand_read_i,
    input  sch_cand_t [  NUM_DIES-1:0] cand_i,
    input  logic      [  NUM_DIES-1:0] seq_room_i,       // sequencer context of the die free
    output logic      [  NUM_DIES-1:0] cand_take_o,
    output logic      [  NUM_DIES-1:0] issued_o,
    output logic      [  NUM_DIES-1:0] cancel_o,         // the build taken last was dropped
    // Channel timeout and reset-done pulses
    input  logic      [CFG.NUM_CH-1:0] chan_tmo_i,
    input  logic      [CFG.NUM_CH-1:0] chan_rst_done_i,
    // Command store read port
    output logic                       ram_req_o,
    output idn_tag_t                   ram_tag_o,
    input  logic                       ram_gnt_i,
    input  idn_cmd_t                   ram_data_i,
    // Channel sequencers
    output idn_op_t   [CFG.NUM_CH-1:0] op_o,
    output logic      [CFG.NUM_CH-1:0] op_valid_o,
    input  logic      [CFG.NUM_CH-1:0] op_ready_i
);

  localparam int unsigned DPC = CFG.DIES_PER_CH;
  localparam int unsigned LDW = (DPC > 1) ? $clog2(DPC) : 1;
  localparam int unsigned CHW = (CFG.NUM_CH > 1) ? $clog2(CFG.NUM_CH) : 1;

  // Channel and die within the channel of every global die (constant tables, so the die of
  // the build selects them without a divide).
  typedef logic [NUM_DIES-1:0][CHW-1:0] die_ch_t;
  typedef logic [NUM_DIES-1:0][LDW-1:0] die_ld_t;

  function automatic die_ch_t mk_die_ch();
    die_ch_t r;
    for (int d = 0; d < NUM_DIES; d++) r[d] = CHW'(d / DPC);
    return r;
  endfunction

  function automatic die_ld_t mk_die_ld();
    die_ld_t r;
    for (int d = 0; d < NUM_DIES; d++) r[d] = LDW'(d % DPC);
    return r;
  endfunction

  localparam die_ch_t DIE_CH = mk_die_ch();
  localparam die_ld_t DIE_LD = mk_die_ld();

  typedef enum logic [2:0] {
    B_IDLE = 3'd0,
    B_RD0  = 3'd1,  // store read of tag[0] requested
    B_RD1  = 3'd2,  // store read of tag[1] requested
    B_WAIT = 3'd3,  // last store data arrives this cycle
    B_WR   = 3'd4
  } bld_e;

  bld_e st_q, st_d;
  sch_cand_t                            c_q;
  logic       [        DW-1:0]          die_q;
  logic                                 rd_first_q;  // the store read granted last cycle was tag[0]
  logic                                 ram_v_q;  // store data arrives this cycle
  idn_smask_t                           mask0_q;
  logic       [           7:0]          faddr_q;
  logic       [IDN_FEAT_W-1:0]          fdata_q;
  logic       [CFG.NUM_CH-1:0]          out_v_q;
  logic       [CFG.NUM_CH-1:0]          rst_q;  // channel reset from TIMEOUT to RESET_DONE
  logic       [CFG.NUM_CH-1:0][LDW-1:0] out_ldie_q;

  // ---------------------------------------------------------------------------------------
  // Die choice
  // ---------------------------------------------------------------------------------------
  logic [CFG.NUM_CH-1:0] ch_has_rd, ch_free;
  logic [NUM_DIES-1:0] req, gnt;
  logic [DW-1:0] gnt_idx;
  logic          take;

  // A die is considered only while its sequencer context can take the operation at once
  // (seq_room_i): one that holds a running and a pending operation would keep its channel's
  // output register, and every other die of the channel, waiting until its running operation
  // ends. The room of a die falls only when an operation of it enters the sequencer, and the
  // builder takes a die only while its channel's output register is empty and builds one
  // operation at a time, so the room seen at the take still holds when the operation
  // reaches the channel.
  always_comb begin
    ch_has_rd = '0;
    for (int d = 0; d < NUM_DIES; d++) begin
      ch_has_rd[d/DPC] |= cand_valid_i[d] && cand_read_i[d] && seq_room_i[d];
    end
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      ch_free[c] = !out_v_q[c];
    end
    for (int d = 0; d < NUM_DIES; d++) begin
      req[d] = (st_q == B_IDLE) && cand_valid_i[d] && seq_room_i[d] && ch_free[d/DPC] &&
               !chan_tmo_i[d/DPC] && !rst_q[d/DPC] && (cand_read_i[d] || !ch_has_rd[d/DPC]);
    end
  end

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_die_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (take),
      .lock_i   (1'b0)
  );

  assign take        = gnt != '0;
  assign cand_take_o = gnt;

  // The candidate taken, selected by the one-hot grant (an AND-OR): the die choice is the
  // longest path of the builder, and the grant is ready before its index.
  sch_cand_t cand_gnt;

  always_comb begin
    cand_gnt = '0;
    for (int d = 0; d < NUM_DIES; d++) begin
      cand_gnt |= gnt[d] ? cand_i[d] : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Build sequence. A channel timeout drops a build for that channel that has not reached
  // the output register: new operations of a channel are held during its reset, and the die
  // offers the operation again after the reset (cancel_o).
  // ---------------------------------------------------------------------------------------
  logic [CHW-1:0] ch_of_die;
  logic           cancel;

  assign ch_of_die = DIE_CH[die_q];
  assign cancel    = (st_q != B_IDLE) && (chan_tmo_i[ch_of_die] || rst_q[ch_of_die]);
  assign cancel_o  = cancel ? (NUM_DIES'(1) << die_q) : '0;

  // The store request depends on the build state only. Assigned apart from the state
  // update, so that the synthesis does not merge it into the state's multiplexer, whose
  // inputs include the candidate taken in this cycle (the store grant reaches the program
  // fetch and the reservation response, which act on the dies in their own cycle).
  assign ram_req_o = (st_q == B_RD0) || (st_q == B_RD1);
  assign ram_tag_o = (st_q == B_RD1) ? c_q.tag[1] : c_q.tag[0];

  always_comb begin
    st_d = st_q;
    case (st_q)
      B_IDLE: begin
        if (take) begin
          st_d = cand_gnt.use_ram ? B_RD0 : B_WR;
        end
      end
      B_RD0: begin
        if (ram_gnt_i) begin
          st_d = c_q.merged ? B_RD1 : B_WAIT;
        end
      end
      B_RD1: begin
        if (ram_gnt_i) begin
          st_d = B_WAIT;
        end
      end
      B_WAIT: begin
        st_d = B_WR;
      end
      B_WR: begin
        st_d = B_IDLE;
      end
      default: st_d = B_IDLE;
    endcase
    if (cancel) begin
      st_d = B_IDLE;
    end
  end

  // Store data of tag[0] is captured; tag[1]'s is combined in B_WAIT.
  idn_smask_t mask_all;
  assign mask_all = (c_q.merged && !rd_first_q) ? (mask0_q | ram_data_i.sect_mask) :
                                                  ram_data_i.sect_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q    <= B_IDLE;
      ram_v_q <= 1'b0;
      rst_q   <= '0;
      die_q   <= '0;
    end else begin
      // The die of the build selects the cancel and the output register: reset.
      if (take) begin
        die_q <= gnt_idx;
      end
      st_q    <= st_d;
      ram_v_q <= ram_req_o && ram_gnt_i;
      rst_q   <= (rst_q | chan_tmo_i) & ~chan_rst_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      c_q <= cand_gnt;
    end
    if (ram_req_o && ram_gnt_i) begin
      rd_first_q <= (st_q == B_RD0);
    end
    if (ram_v_q) begin
      mask0_q <= mask_all;
      if (rd_first_q) begin
        faddr_q <= ram_data_i.feat_addr;
        fdata_q <= ram_data_i.feat_data;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Channel output registers
  // ---------------------------------------------------------------------------------------
  idn_op_t op_new;

  always_comb begin
    op_new            = '0;
    op_new.kind       = c_q.kind;
    op_new.raw        = c_q.raw;
    op_new.cache      = c_q.cache;
    op_new.retry      = c_q.retry;
    op_new.retry_idx  = c_q.retry_idx;
    op_new.ldie       = IDN_LDIE_W'(DIE_LD[die_q]);
    op_new.plane_mask = c_q.plane_mask;
    op_new.block      = c_q.block;
    op_new.page       = c_q.page;
    op_new.t          = c_q.t;
    op_new.tag        = c_q.tag;
    op_new.head_slot  = c_q.head;
    // A merged program has one chain per tag: plane 1's chain starts at head_slot_p1. A merged
    // read shares one chain (plane 0 sectors first) and leaves head_slot_p1 at zero.
    if (c_q.merged && (c_q.kind == IDN_NOP_PROGRAM)) begin
      op_new.head_slot_p1 = c_q.head1;
    end
    if (c_q.use_ram) begin
      op_new.sect_mask = mask0_q;
      op_new.feat_addr = faddr_q;
      op_new.feat_data = fdata_q;
    end else begin
      op_new.sect_mask = c_q.sect_mask;
      op_new.feat_addr = c_q.feat_addr;
      op_new.feat_data = c_q.feat_data;
    end
  end

  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_v_q[c]    <= 1'b0;
        out_ldie_q[c] <= '0;
      end else if ((st_q == B_WR) && !cancel && (ch_of_die == CHW'(c))) begin
        out_v_q[c]    <= 1'b1;
        out_ldie_q[c] <= DIE_LD[die_q];
      end else if (op_ready_i[c]) begin
        out_v_q[c] <= 1'b0;
      end
    end
    always_ff @(posedge clk_i) begin
      if ((st_q == B_WR) && !cancel && (ch_of_die == CHW'(c))) begin
        op_o[c] <= op_new;
      end
    end
    assign op_valid_o[c] = out_v_q[c];
    for (genvar l = 0; l < DPC; l++) begin : g_issued
      assign issued_o[c*DPC+l] = out_v_q[c] && op_ready_i[c] && (out_ldie_q[c] == LDW'(l));
    end
  end

`ifndef SYNTHESIS
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cand_take_o));
  a_out_free_at_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (st_q == B_WR) |-> !out_v_q[ch_of_die]);
  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_chk
    a_op_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o[c] && !op_ready_i[c] |=> op_valid_o[c] && $stable(
        op_o[c]
    ));
  end
`endif

endmodule
