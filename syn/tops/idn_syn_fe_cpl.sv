// idn_syn_fe_cpl: layout top of the front end's completion writer (idn_fe_cpl, u_fe.u_cpl).
// Function: idn_fe_cpl with the configuration and struct types of idn_syn_pkg, port for port.
// Latency, handshakes: those of idn_fe_cpl (wiring only).
module idn_syn_fe_cpl
  import idn_syn_pkg::*;
#(
    localparam int unsigned NCQ    = CFG.NUM_CQ,
    localparam int unsigned RW     = idn_pkg::IDN_RIDX_W,
    localparam int unsigned META_W = 5
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Ring registers and status
    input  idn_pkg::idn_ring_regs_t [   NCQ-1:0]         ring_regs_i,
    output logic                    [   NCQ-1:0][RW-1:0] cq_tail_o,
    output logic                    [   NCQ-1:0]         cq_stopped_o,
    // Completion requests (recovery engine)
    input  idn_pkg::idn_cpl_req_t                        cpl_req_i,
    input  logic                                         cpl_req_valid_i,
    output logic                                         cpl_req_ready_o,
    // INVALID completions (dispatch)
    output logic                    [   NCQ-1:0]         inv_free_o,
    input  logic                                         inv_push_i,
    input  logic                    [       1:0]         inv_ring_i,
    input  idn_pkg::idn_tag_t                            inv_tag_i,
    input  logic                                         inv_tag_ok_i,
    input  logic                    [       1:0]         inv_cls_i,
    input  logic                                         inv_irq_i,
    // Tag table
    output logic                                         meta_rd_en_o,
    output idn_pkg::idn_tag_t                            meta_rd_tag_o,
    input  logic                    [META_W-1:0]         meta_rd_data_i,
    output logic                                         free_o,
    output idn_pkg::idn_tag_t                            free_tag_o,
    output logic                                         cplw_o,
    output idn_pkg::idn_tag_t                            cplw_tag_o,
    // AXI master write client
    output mem_req_t                                     wr_req_o,
    output logic                                         wr_req_valid_o,
    input  logic                                         wr_req_ready_i,
    output mem_wdat_t                                    wr_dat_o,
    output logic                                         wr_dat_valid_o,
    input  logic                                         wr_dat_ready_i,
    input  mem_wrsp_t                                    wr_rsp_i,
    input  logic                                         wr_rsp_valid_i,
    output logic                                         wr_rsp_ready_o,
    // Events
    output idn_pkg::idn_cpl_ev_t                         cpl_ev_o,
    output logic                                         cpl_ev_valid_o,
    output logic                                         err_valid_o,
    input  logic                                         err_ready_i,
    output idn_pkg::idn_tag_t                            err_tag_o,
    output logic                    [       1:0]         err_ring_o,
    output logic                    [    RW-1:0]         err_ridx_o
);

  idn_fe_cpl #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_regs_i    (ring_regs_i),
      .cq_tail_o      (cq_tail_o),
      .cq_stopped_o   (cq_stopped_o),
      .cpl_req_i      (cpl_req_i),
      .cpl_req_valid_i(cpl_req_valid_i),
      .cpl_req_ready_o(cpl_req_ready_o),
      .inv_free_o     (inv_free_o),
      .inv_push_i     (inv_push_i),
      .inv_ring_i     (inv_ring_i),
      .inv_tag_i      (inv_tag_i),
      .inv_tag_ok_i   (inv_tag_ok_i),
      .inv_cls_i      (inv_cls_i),
      .inv_irq_i      (inv_irq_i),
      .meta_rd_en_o   (meta_rd_en_o),
      .meta_rd_tag_o  (meta_rd_tag_o),
      .meta_rd_data_i (meta_rd_data_i),
      .free_o         (free_o),
      .free_tag_o     (free_tag_o),
      .cplw_o         (cplw_o),
      .cplw_tag_o     (cplw_tag_o),
      .wr_req_o       (wr_req_o),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_dat_o       (wr_dat_o),
      .wr_dat_valid_o (wr_dat_valid_o),
      .wr_dat_ready_i (wr_dat_ready_i),
      .wr_rsp_i       (wr_rsp_i),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_ready_o (wr_rsp_ready_o),
      .cpl_ev_o       (cpl_ev_o),
      .cpl_ev_valid_o (cpl_ev_valid_o),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_tag_o      (err_tag_o),
      .err_ring_o     (err_ring_o),
      .err_ridx_o     (err_ridx_o)
  );

endmodule
