// idn_sched_pf: program fetch sender of the die scheduler.
// Function: completes the fetch requests of granted programs (tag and chain head, from the
//   reservation unit's fetch queue) and the pending copyback fetches of the dies (chosen
//   round-robin, one at a time) from the command store into idn_prog_fetch_t requests to
//   the DMA; the two take the command store's read port in turn when both wait. A
//   copyback's fetch has its destination die, block, page and t and its chain from its
//   program entry, reenc set and discard when its read failed. The copyback grant is
//   registered and the granted die's fields are read in the next cycle.
// Latency: the store's word arrives one cycle after the read port's grant and enters a
//   two-entry output FIFO; a copyback's fetch register loads 2 cycles after its offer wins.
// Handshakes: fetch_valid_i/fetch_ready_o and prog_fetch_o valid/ready; cbf_take_o one pulse
//   per offer taken (in the cycle it is granted); the command store port is a request held
//   until granted, its data one cycle after the grant.
module idn_sched_pf
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Fetch requests of granted programs (the reservation unit's fetch queue)
    input  logic                           fetch_valid_i,
    output logic                           fetch_ready_o,
    input  idn_tag_t                       fetch_tag_i,
    input  idn_slot_t                      fetch_head_i,
    // Pending copyback fetches of the dies; the fields of the one taken in the last cycle
    input  logic            [NUM_DIES-1:0] cbf_valid_i,
    input  sch_cbf_t        [NUM_DIES-1:0] cbf_i,
    output logic            [NUM_DIES-1:0] cbf_take_o,
    // Command store read port
    output logic                           ram_req_o,
    output idn_tag_t                       ram_tag_o,
    input  logic                           ram_gnt_i,
    input  idn_cmd_t                       ram_data_i,
    // Program data fetches to the DMA
    output idn_prog_fetch_t                prog_fetch_o,
    output logic                           prog_fetch_valid_o,
    input  logic                           prog_fetch_ready_i
);

  localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int unsigned PF_Q = 2;

  logic pf_pend_q, pf_in_ready;
  idn_slot_t pf_head_q;
  idn_prog_fetch_t pf_new;
  logic [$clog2(PF_Q+1)-1:0] pf_count;

  // Pending copyback fetches: one die's offer at a time, round-robin; the grant is
  // registered and the granted die's fields (read from its entry in the cycle after its
  // take) are loaded into one register (destination die, the program entry's fields) in the
  // next cycle, so the multiplexer across the dies starts from a register, not from the
  // arbiter. The take clears the die's pending flag.
  logic [NUM_DIES-1:0] cbf_gnt;
  logic [DW-1:0] cbf_gnt_idx, cbf_die_q, cbr_die_q;
  logic cbr_v_q, cbf_load, cbf_ld_q, fs_cb, fs_cb_q, cb_turn_q;
  sch_cbf_t cbr_q;

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_cbf_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cbf_valid_i & {NUM_DIES{!cbr_v_q && !cbf_ld_q}}),
      .gnt_o    (cbf_gnt),
      .gnt_idx_o(cbf_gnt_idx),
      .ack_i    (cbf_load),
      .lock_i   (1'b0)
  );

  assign cbf_load      = cbf_gnt != '0;
  assign cbf_take_o    = cbf_gnt;

  // The fetch sender: granted programs (fetch queue) and pending copyback fetches take the
  // command store in turn when both wait. A fetch is completed from the command store only
  // when the output queue is empty, so the store data always has room the cycle it arrives.
  assign fs_cb         = cbr_v_q && (!fetch_valid_i || cb_turn_q);
  assign ram_req_o     = (fetch_valid_i || cbr_v_q) && !pf_pend_q && (pf_count == '0);
  assign ram_tag_o     = fs_cb ? cbr_q.tag : fetch_tag_i;
  assign fetch_ready_o = ram_gnt_i && !fs_cb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_pend_q <= 1'b0;
      fs_cb_q   <= 1'b0;
      cb_turn_q <= 1'b0;
      cbr_v_q   <= 1'b0;
      cbr_die_q <= '0;
      cbf_ld_q  <= 1'b0;
      cbf_die_q <= '0;
    end else begin
      pf_pend_q <= ram_gnt_i;
      if (ram_gnt_i) begin
        fs_cb_q   <= fs_cb;
        cb_turn_q <= !fs_cb;
      end
      cbf_ld_q <= cbf_load;
      if (cbf_load) begin
        cbf_die_q <= cbf_gnt_idx;
      end
      if (cbf_ld_q) begin
        cbr_v_q   <= 1'b1;
        cbr_die_q <= cbf_die_q;
      end else if (ram_gnt_i && fs_cb) begin
        cbr_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cbf_ld_q) begin
      cbr_q <= cbf_i[cbf_die_q];
    end
  end

  // Fields of the fetch whose store word arrives: a copyback's destination and chain are
  // captured from its register at the grant (the register may be reloaded meanwhile).
  sch_cbf_t          pf_cb_q;
  logic     [DW-1:0] pf_cb_die_q;

  always_ff @(posedge clk_i) begin
    if (ram_gnt_i) begin
      pf_head_q   <= fetch_head_i;
      pf_cb_q     <= cbr_q;
      pf_cb_die_q <= cbr_die_q;
    end
  end

  always_comb begin
    pf_new           = '0;
    pf_new.tag       = ram_data_i.tag;
    pf_new.raw       = ram_data_i.raw;
    pf_new.sect_mask = ram_data_i.sect_mask;
    if (fs_cb_q) begin
      pf_new.head_slot = pf_cb_q.head;
      pf_new.t         = pf_cb_q.t;
      pf_new.die       = IDN_DIE_W'(pf_cb_die_q);
      pf_new.block     = pf_cb_q.block;
      pf_new.page      = pf_cb_q.page;
      pf_new.reenc     = 1'b1;
      pf_new.discard   = !pf_cb_q.ok;
    end else begin
      pf_new.head_slot = pf_head_q;
      pf_new.t         = ram_data_i.t;
      pf_new.die       = ram_data_i.die;
      pf_new.block     = ram_data_i.block;
      pf_new.page      = ram_data_i.page;
    end
  end

  idn_fifo #(
      .T    (idn_prog_fetch_t),
      .DEPTH(PF_Q)
  ) u_pf_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pf_pend_q),
      .in_ready_o (pf_in_ready),
      .in_data_i  (pf_new),
      .out_valid_o(prog_fetch_valid_o),
      .out_ready_i(prog_fetch_ready_i),
      .out_data_o (prog_fetch_o),
      .count_o    (pf_count)
  );


  logic unused;
  assign unused = ^{pf_in_ready, ram_data_i};

`ifndef SYNTHESIS
  a_cb_fetch_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_pend_q && fs_cb_q |-> (ram_data_i.tag == pf_cb_q.tag));
  a_cbf_load_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cbf_gnt));
  a_pf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_pend_q |-> pf_in_ready);
  a_prog_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_fetch_valid_o && !prog_fetch_ready_i |=> prog_fetch_valid_o && $stable(
      prog_fetch_o
  ));
`endif

endmodule
