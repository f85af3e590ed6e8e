// idn_xor_rdsel: the XOR engine's context reads shared by the read-out unit and the parity fill.
// Function: context read requests of the read-out unit (0) and of the DMA's parity fill (1)
//   go by round robin to the front end's read request port (merged there onto the engine's
//   command port), the grant held until the request is taken. The engine runs its read-out
//   sweeps one at a time in the order their requests were taken, so a FIFO of requester
//   indices (pushed when a request is taken, popped at the last beat of a read-out) routes
//   each read-out beat to its requester; a request waits while that FIFO is full.
// Latency: none added (combinational grant and routing).
// Handshakes: valid/ready on the requests and on the read-out beats; a requester's ready
//   for a beat comes from that requester only.
module idn_xor_rdsel #(
    parameter  int unsigned DEPTH = 4,  // context reads taken and not yet read out
    localparam int unsigned CW    = idn_pkg::IDN_XCTX_W
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Context read requests: requesters
    input  logic [   1:0][CW-1:0] rd_ctx_i,
    input  logic [   1:0]         rd_valid_i,
    output logic [   1:0]         rd_ready_o,
    // Context read requests: front end
    output logic [CW-1:0]         rd_ctx_o,
    output logic                  rd_valid_o,
    input  logic                  rd_ready_i,
    // Read-out beats: engine
    input  logic                  ro_last_i,
    input  logic                  ro_valid_i,
    output logic                  ro_ready_o,
    // Read-out beats: requesters (the beat itself is fanned out beside this unit)
    output logic [   1:0]         ro_valid_o,
    input  logic [   1:0]         ro_ready_i
);

  logic [                1:0] gnt;
  logic                       gnt_idx;
  logic                       rd_fire;
  logic                       own_valid;
  logic                       own;
  logic                       own_room;
  logic                       ro_fire;
  logic [$clog2(DEPTH+1)-1:0] unused_own_count;

  idn_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_valid_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (rd_fire),
      .lock_i   (1'b0)
  );

  // A request goes out only while the owner FIFO has room for its requester index: a read
  // taken without room would lose the index and misroute its beats. The room only grows
  // while a request waits (it falls at a take alone), so a presented request stays presented.
  assign rd_valid_o = (gnt != '0) && own_room;
  assign rd_ctx_o   = rd_ctx_i[gnt_idx];
  assign rd_fire    = rd_valid_o && rd_ready_i;
  assign rd_ready_o = gnt & {2{rd_ready_i && own_room}};

  idn_fifo #(
      .T    (logic),
      .DEPTH(DEPTH)
  ) u_own (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_fire),
      .in_ready_o (own_room),
      .in_data_i  (gnt_idx),
      .out_valid_o(own_valid),
      .out_ready_i(ro_fire && ro_last_i),
      .out_data_o (own),
      .count_o    (unused_own_count)
  );

  assign ro_valid_o[0] = ro_valid_i && own_valid && !own;
  assign ro_valid_o[1] = ro_valid_i && own_valid && own;
  assign ro_ready_o    = own_valid && ro_ready_i[own];
  assign ro_fire       = ro_valid_i && ro_ready_o;

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_ctx_o
  ))
  else $error("idn_xor_rdsel: context read request not held");
  a_own_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire |-> own_room)
  else $error("idn_xor_rdsel: more context reads outstanding than the owner FIFO holds");
  a_ro_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_valid_i |-> own_valid)
  else $error("idn_xor_rdsel: read-out beat without a context read taken");
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("idn_xor_rdsel: grant not one-hot");
`endif

endmodule
