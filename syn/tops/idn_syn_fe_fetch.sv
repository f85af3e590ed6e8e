// idn_syn_fe_fetch: layout top of the front end's ring fetch (idn_fe_fetch, u_fe.u_fetch).
// Function: idn_fe_fetch with the configuration and struct types of idn_syn_pkg, port for
//   port.
// Latency, handshakes: those of idn_fe_fetch (wiring only).
module idn_syn_fe_fetch
  import idn_syn_pkg::*;
#(
    localparam int unsigned NSQ    = CFG.NUM_SQ,
    localparam int unsigned RW     = idn_pkg::IDN_RIDX_W,
    localparam int unsigned BPD    = 512 / CFG.AXI_DW,
    localparam int unsigned WORD_W = (BPD > 1) ? $clog2(BPD) : 1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Ring registers and status
    input  logic                                             fetch_en_i,
    input  idn_pkg::idn_ring_regs_t [       NSQ-1:0]         ring_regs_i,
    output logic                    [       NSQ-1:0][RW-1:0] sq_head_o,
    output logic                    [       NSQ-1:0]         sq_stopped_o,
    // AXI master read client
    output mem_req_t                                         rd_req_o,
    output logic                                             rd_req_valid_o,
    input  logic                                             rd_req_ready_i,
    input  mem_rdat_t                                        rd_dat_i,
    input  logic                                             rd_dat_valid_i,
    output logic                                             rd_dat_ready_o,
    // Dispatch side: landed descriptors, their ring index, RAM read and pop
    output logic                    [       NSQ-1:0]         dsc_avail_o,
    output logic                    [       NSQ-1:0][RW-1:0] dsc_idx_o,
    input  logic                                             dsc_rd_en_i,
    input  logic                    [           1:0]         dsc_rd_ring_i,
    input  logic                    [    WORD_W-1:0]         dsc_rd_word_i,
    output logic                    [CFG.AXI_DW-1:0]         dsc_rd_data_o,
    input  logic                                             dsc_pop_i,
    input  logic                    [           1:0]         dsc_pop_ring_i,
    // SQ fetch error event
    output logic                                             err_valid_o,
    input  logic                                             err_ready_i,
    output logic                    [           1:0]         err_ring_o,
    output logic                    [        RW-1:0]         err_ridx_o
);

  idn_fe_fetch #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fetch_en_i    (fetch_en_i),
      .ring_regs_i   (ring_regs_i),
      .sq_head_o     (sq_head_o),
      .sq_stopped_o  (sq_stopped_o),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_dat_i      (rd_dat_i),
      .rd_dat_valid_i(rd_dat_valid_i),
      .rd_dat_ready_o(rd_dat_ready_o),
      .dsc_avail_o   (dsc_avail_o),
      .dsc_idx_o     (dsc_idx_o),
      .dsc_rd_en_i   (dsc_rd_en_i),
      .dsc_rd_ring_i (dsc_rd_ring_i),
      .dsc_rd_word_i (dsc_rd_word_i),
      .dsc_rd_data_o (dsc_rd_data_o),
      .dsc_pop_i     (dsc_pop_i),
      .dsc_pop_ring_i(dsc_pop_ring_i),
      .err_valid_o   (err_valid_o),
      .err_ready_i   (err_ready_i),
      .err_ring_o    (err_ring_o),
      .err_ridx_o    (err_ridx_o)
  );

endmodule
