// idn_xprog_if: signals of the XOR program-side cluster bench (idn_dma and idn_xor_rdsel).
// Function: one interface instance connects the DUT cluster and the bench classes; names
//   follow the DMA's ports without the direction suffix; rs_* are the ports of the context
//   read selector (requester 0 is the read-out unit, 1 the DMA's parity fill).
// Latency, handshakes: none (wires only).
interface idn_xprog_if (
    input logic clk
);
  import xprog_tb_pkg::*;

  logic                                           rst_n;
  // AXI master read client (the bench's programs need no write client)
  mem_req_t                                       rd_req;
  logic                                           rd_req_valid;
  logic                                           rd_req_ready;
  mem_rdat_t                                      rd_dat;
  logic                                           rd_dat_valid;
  logic                                           rd_dat_ready;
  // Buffer write port (slot words) and next-slot lookup
  buf_req_t                                       bufw_req;
  logic                                           bufw_req_valid;
  logic                                           bufw_req_ready;
  idn_pkg::idn_slot_t                             nxt_slot;
  logic                                           nxt_valid;
  logic                                           nxt_ready;
  idn_pkg::idn_slot_t                             nxt_rsp;
  logic                                           nxt_rsp_valid;
  // Frees
  idn_pkg::idn_free_req_t                         free;
  logic                                           free_valid;
  logic                                           free_ready;
  // Program fetches and program ready
  idn_pkg::idn_prog_fetch_t                       prog_fetch;
  logic                                           prog_fetch_valid;
  logic                                           prog_fetch_ready;
  idn_pkg::idn_tag_t                              prog_ready_tag;
  logic                                           prog_ready_valid;
  logic                                           prog_ready_err;
  // Codec
  idn_pkg::idn_enc_job_t                          enc_job;
  logic                                           enc_job_valid;
  logic                                           enc_job_ready;
  idn_pkg::idn_enc_done_t                         enc_done;
  logic                                           enc_done_valid;
  logic                                           enc_done_ready;
  // Events
  idn_pkg::idn_dma_ev_t                           dma_ev;
  logic                                           dma_ev_valid;
  logic                                           dma_ev_ready;
  // Scatter-list lookup
  idn_pkg::idn_tag_t                              sgl_tag;
  logic                                           sgl_valid;
  logic                                           sgl_ready;
  idn_pkg::idn_sgl_t                              sgl;
  logic                                           sgl_rsp_valid;
  // Deliveries: only releases (stop_end) of stopped tags, the recovery engine's role
  idn_pkg::idn_deliver_t                          deliver;
  logic                                           deliver_valid;
  logic                                           deliver_ready;
  // Abort and command acceptance (snoop)
  logic                                           abort_valid;
  idn_pkg::idn_tag_t                              abort_tag;
  logic                                           cmd_valid;
  idn_pkg::idn_tag_t                              cmd_tag;
  // XOR stream 0 and poison
  idn_pkg::idn_xor_sw_t                           xsw0;
  logic                     [CFG.AXI_DW-1:0]      xsw0_data;
  logic                                           xsw0_valid;
  logic                                           xsw0_ready;
  idn_pkg::idn_xor_poison_t                       xpoison;
  logic                                           xpoison_valid;
  // Context read selector: requesters (0 read-out unit, 1 the DMA's xrd)
  logic                     [           1:0][1:0] rs_ctx;
  logic                     [           1:0]      rs_valid;
  logic                     [           1:0]      rs_ready;
  // Context read selector: front end's read request port (the engine model)
  logic                     [           1:0]      fe_ctx;
  logic                                           fe_valid;
  logic                                           fe_ready;
  // Read-out beats of the engine and their routing
  idn_pkg::idn_xor_ro_t                           ro;
  logic                     [CFG.AXI_DW-1:0]      ro_data;
  logic                                           ro_valid;
  logic                                           ro_ready;
  logic                     [           1:0]      ro_valid_r;
  logic                     [           1:0]      ro_ready_r;
  // Bench cycle counter (incremented at every rising edge)
  longint unsigned                                cycle;
  bit                                             test_done;

endinterface
