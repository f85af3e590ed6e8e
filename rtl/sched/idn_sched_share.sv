// idn_sched_share: channel share of the read reservations.
// Function: per channel, the slots reserved by its reads whose data has not landed yet: the
//   sector counts of the reads that hold slots and have not seen DATA_DONE, less the sectors
//   of the channel landed since its last read data output ended. A die's read request has
//   priority when the die holds no such read itself and its channel's count plus the request
//   stays within the channel's share of the buffer (BUF_SECTORS / NUM_CH): the next read of a
//   channel is then reserved about when the channel's bus needs it, on a die that can start
//   its array read at once, instead of every die reserving as soon as slots free.
// Latency: a take acts on its die's entries one cycle after the take, they reach the die's
//   sum one cycle after they change and the channel count one cycle later; a channel's dies
//   have no priority in the three cycles after a take of that channel, until the take is
//   counted (pri_o depends on no take of the same cycle).
// Handshakes: none (levels and pulses); pri_o is a hint to the reservation choice.
module idn_sched_share
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Per die and entry: a read holding slots, data not yet out; its sector count
    input  logic [  NUM_DIES-1:0][   N_ENT-1:0]               ent_hold_i,
    input  logic [  NUM_DIES-1:0][   N_ENT-1:0][IDN_SECT_W:0] ent_cnt_i,
    // Per channel: a sector landed (decode job taken); a read data output ended (DATA_DONE
    // of a read, TIMEOUT, RESET_DONE)
    input  logic [CFG.NUM_CH-1:0]                             land_i,
    input  logic [CFG.NUM_CH-1:0]                             xfer_end_i,
    // Read reservation requests and takes
    input  logic [  NUM_DIES-1:0][IDN_SECT_W:0]               rd_cnt_i,
    input  logic [  NUM_DIES-1:0]                             rd_take_i,
    output logic [  NUM_DIES-1:0]                             pri_o
);

  localparam int unsigned DPC = CFG.DIES_PER_CH;
  localparam int unsigned SHARE = CFG.BUF_SECTORS / CFG.NUM_CH;
  localparam int unsigned CNT_MAX = (1 << (IDN_SECT_W + 1)) - 1;
  localparam int unsigned DSUM_W = $clog2(N_ENT * CNT_MAX + 1);
  localparam int unsigned CSUM_W = $clog2(DPC * N_ENT * CNT_MAX + 1);
  localparam int unsigned GUARD = 3;

  localparam int unsigned LAND_W = CSUM_W + 2;
  localparam int unsigned ROOM_W = $clog2(SHARE + 1);

  typedef logic [DSUM_W-1:0] dsum_t;
  typedef logic [CSUM_W-1:0] csum_t;
  typedef logic [LAND_W-1:0] land_t;

  if (SHARE == 0) begin : g_check_share
    $fatal(1, "idn_sched_share: fewer buffer slots than channels");
  end

  // ---------------------------------------------------------------------------------------
  // Per die: slots of its reads not yet landed (registered)
  // ---------------------------------------------------------------------------------------
  dsum_t [NUM_DIES-1:0] dsum_d, dsum_q;

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      dsum_d[d] = '0;
      for (int i = 0; i < N_ENT; i++) begin
        dsum_d[d] += ent_hold_i[d][i] ? DSUM_W'(ent_cnt_i[d][i]) : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dsum_q <= '0;
    end else begin
      dsum_q <= dsum_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per channel: sectors landed since the last read data output ended
  // ---------------------------------------------------------------------------------------
  // The end is applied one cycle late: the read's DATA_DONE leaves its die's sum in the same
  // cycle as its landings leave this count, so the channel count never counts them twice.
  land_t [CFG.NUM_CH-1:0] land_q;
  logic  [CFG.NUM_CH-1:0] xfer_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q     <= '0;
      xfer_end_q <= '0;
    end else begin
      xfer_end_q <= xfer_end_i;
      for (int c = 0; c < CFG.NUM_CH; c++) begin
        if (xfer_end_q[c]) begin
          land_q[c] <= LAND_W'(land_i[c]);
        end else if (land_i[c] && (land_q[c] != '1)) begin
          land_q[c] <= land_q[c] + LAND_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per channel: reserved slots not yet landed (registered); takes of the last cycles
  // ---------------------------------------------------------------------------------------
  // The channel's room is registered as the share less the count (over: the count exceeds
  // the share), so a request is compared with it without an adder after the request count
  // (a request count depends on the die's whole reservation choice).
  csum_t [CFG.NUM_CH-1:0] csum, unl;
  logic [CFG.NUM_CH-1:0][ROOM_W-1:0] room_q;
  logic [CFG.NUM_CH-1:0] over_q;
  logic [GUARD-1:0][NUM_DIES-1:0] take_q;
  logic [CFG.NUM_CH-1:0] recent;

  always_comb begin
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      csum[c] = '0;
      for (int k = 0; k < DPC; k++) begin
        csum[c] += CSUM_W'(dsum_q[c*DPC+k]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      unl[c] = (LAND_W'(csum[c]) > land_q[c]) ? CSUM_W'(LAND_W'(csum[c]) - land_q[c]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
      over_q <= '0;
      take_q <= '0;
    end else begin
      for (int c = 0; c < CFG.NUM_CH; c++) begin
        over_q[c] <= 32'(unl[c]) > SHARE;
        room_q[c] <= (32'(unl[c]) > SHARE) ? '0 : ROOM_W'(SHARE - 32'(unl[c]));
      end
      take_q <= {take_q[GUARD-2:0], rd_take_i};
    end
  end

  always_comb begin
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      recent[c] = 1'b0;
      for (int k = 0; k < DPC; k++) begin
        for (int g = 0; g < GUARD; g++) begin
          recent[c] |= take_q[g][c*DPC+k];
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      pri_o[d] = (dsum_q[d] == '0) && !recent[d/DPC] && !over_q[d/DPC] &&
                 (32'(rd_cnt_i[d]) <= 32'(room_q[d/DPC]));
    end
  end

`ifndef SYNTHESIS
  // A channel lands about the slots its reads hold between two ends of a data output (an
  // aborted output may end without DATA_DONE), far below the saturation of the count.
  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_chk
    a_land_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) land_q[c] != '1);
  end
  // The room compare is the count compare: count plus request within the share.
  csum_t [CFG.NUM_CH-1:0] unl_chk_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unl_chk_q <= '0;
    end else begin
      unl_chk_q <= unl;
    end
  end
  for (genvar d = 0; d < NUM_DIES; d++) begin : g_chk_pri
    a_pri_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pri_o[d] == ((dsum_q[d] == '0) && !recent[d/DPC] &&
                   ((32'(unl_chk_q[d/DPC]) + 32'(rd_cnt_i[d])) <= SHARE)));
  end
`endif

endmodule
