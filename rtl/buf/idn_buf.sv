// idn_buf: buffer manager. Banked sector SRAM shared by the channels, the codec lanes, the
//   correction unit and the DMA, with the slot allocator (free list, page reservations, slot
//   chains, next-slot lookups, frees).
// Function: clients 0..NUM_CH-1 are the channels, NUM_CH..NUM_CH+NUM_LANES-1 the codec lanes,
//   then the correction unit, the DMA read port and the DMA write port. Slots hold
//   idn_slot_words(CFG) words of AXI_DW bits. Lookup ports: channels, then the DMA. Free
//   ports: channels, the DMA, the recovery engine. After reset the free list fills for
//   BUF_SECTORS cycles; res_req_ready_o and free_ready_o stay low until then and
//   free_count_o reaches BUF_SECTORS when it is done. prog_room_o: slots programs may still
//   reserve (the quota in force, limited to leave room for the largest read, less the slots
//   programs hold). Chain releases free whole chains that no client frees.
// Latency: client read data RD_LAT = 3 cycles after the grant (idn_buf_banks); lookups 2
//   cycles after the grant; reservation response count + 1 cycles after the grant.
// Handshakes: see the specification's interface chapter (buffer client port, buffer
//   reservation and slot chains): valid/ready requests, response valids without ready.
module idn_buf #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    localparam int unsigned N_CLI = CFG.NUM_CH + CFG.NUM_LANES + 3,
    localparam int unsigned N_NXT = CFG.NUM_CH + 1,
    localparam int unsigned N_FREE = CFG.NUM_CH + 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Client ports: request (valid/ready) and read response (valid)
    input  buf_req_t               [            N_CLI-1:0] req_i,
    input  logic                   [            N_CLI-1:0] req_valid_i,
    output logic                   [            N_CLI-1:0] req_ready_o,
    output buf_rsp_t               [            N_CLI-1:0] rsp_o,
    output logic                   [            N_CLI-1:0] rsp_valid_o,
    // Reservations from the die scheduler
    input  idn_pkg::idn_res_req_t                          res_req_i,
    input  logic                                           res_req_valid_i,
    output logic                                           res_req_ready_o,
    output idn_pkg::idn_res_rsp_t                          res_rsp_o,
    output logic                                           res_rsp_valid_o,
    input  logic                                           res_rsp_ready_i,
    // Next-slot lookups (channels, then the DMA)
    input  idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_slot_i,
    input  logic                   [            N_NXT-1:0] nxt_valid_i,
    output logic                   [            N_NXT-1:0] nxt_ready_o,
    output idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_rsp_o,
    output logic                   [            N_NXT-1:0] nxt_rsp_valid_o,
    // Frees (channels, the DMA, the recovery engine)
    input  idn_pkg::idn_free_req_t [           N_FREE-1:0] free_i,
    input  logic                   [           N_FREE-1:0] free_valid_i,
    output logic                   [           N_FREE-1:0] free_ready_o,
    // Chain releases from the die scheduler
    input  idn_pkg::idn_res_rel_t                          rel_i,
    input  logic                                           rel_valid_i,
    output logic                                           rel_ready_o,
    // Control and status
    input  idn_pkg::idn_ctl_t                              ctl_i,
    output logic                   [idn_pkg::IDN_SLOT_W:0] free_count_o,
    output logic                   [idn_pkg::IDN_SLOT_W:0] prog_room_o
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_buf: illegal configuration");
  end
  if (idn_pkg::idn_slot_words(CFG) > (1 << idn_pkg::IDN_BWORD_W)) begin : g_check_words
    $fatal(1, "idn_buf: slot words exceed the word index field");
  end

  // Only the program quota of the control struct is used here.
  idn_pkg::idn_ctl_t unused_ctl;
  assign unused_ctl = ctl_i;

  logic init_done;

  idn_buf_banks #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .N_CLI    (N_CLI)
  ) u_banks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .rsp_o      (rsp_o),
      .rsp_valid_o(rsp_valid_o)
  );

  idn_buf_alloc #(
      .CFG   (CFG),
      .N_NXT (N_NXT),
      .N_FREE(N_FREE)
  ) u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .res_req_i      (res_req_i),
      .res_req_valid_i(res_req_valid_i),
      .res_req_ready_o(res_req_ready_o),
      .res_rsp_o      (res_rsp_o),
      .res_rsp_valid_o(res_rsp_valid_o),
      .res_rsp_ready_i(res_rsp_ready_i),
      .nxt_slot_i     (nxt_slot_i),
      .nxt_valid_i    (nxt_valid_i),
      .nxt_ready_o    (nxt_ready_o),
      .nxt_rsp_o      (nxt_rsp_o),
      .nxt_rsp_valid_o(nxt_rsp_valid_o),
      .free_i         (free_i),
      .free_valid_i   (free_valid_i),
      .free_ready_o   (free_ready_o),
      .rel_i          (rel_i),
      .rel_valid_i    (rel_valid_i),
      .rel_ready_o    (rel_ready_o),
      .prog_quota_i   (ctl_i.prog_quota),
      .free_count_o   (free_count_o),
      .prog_room_o    (prog_room_o),
      .init_done_o    (init_done)
  );

`ifndef SYNTHESIS
  // Nothing is granted to the scheduler or accepted from a free port before the free list
  // is complete.
  a_no_res_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> !res_req_ready_o)
  else $error("idn_buf: reservation accepted before the free list was initialized");
  a_no_free_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> (free_ready_o == '0))
  else $error("idn_buf: free accepted before the free list was initialized");
  a_init_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      init_done
  ) |-> (32'(free_count_o) == CFG.BUF_SECTORS))
  else $error("idn_buf: free list incomplete after initialization");
`endif

endmodule
