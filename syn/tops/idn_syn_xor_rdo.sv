// idn_syn_xor_rdo: synthesis and layout top of the XOR read-out unit (idn_xor_rdo, u_xor_rdo).
// Function: idn_xor_rdo with the configuration and struct types of idn_syn_pkg, port for port.
// Latency, handshakes: those of idn_xor_rdo (wiring only).
module idn_syn_xor_rdo
  import idn_syn_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Read-outs from the front end
    input  idn_pkg::idn_xro_req_t                           req_i,
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    // Abort by tag
    input  logic                                            abort_valid_i,
    input  idn_pkg::idn_tag_t                               abort_tag_i,
    // Scatter-list lookup (tag table)
    output idn_pkg::idn_tag_t                               sgl_tag_o,
    output logic                                            sgl_valid_o,
    input  logic                                            sgl_ready_i,
    input  idn_pkg::idn_sgl_t                               sgl_i,
    input  logic                                            sgl_valid_i,
    // Context read request
    output logic                  [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_o,
    output logic                                            xrd_valid_o,
    input  logic                                            xrd_ready_i,
    // XOR engine read-out stream
    input  idn_pkg::idn_xor_ro_t                            ro_i,
    input  logic                  [         CFG.AXI_DW-1:0] ro_data_i,
    input  logic                                            ro_valid_i,
    output logic                                            ro_ready_o,
    // AXI master write client
    output mem_req_t                                        wr_req_o,
    output logic                                            wr_req_valid_o,
    input  logic                                            wr_req_ready_i,
    output mem_wdat_t                                       wr_dat_o,
    output logic                                            wr_dat_valid_o,
    input  logic                                            wr_dat_ready_i,
    input  mem_wrsp_t                                       wr_rsp_i,
    input  logic                                            wr_rsp_valid_i,
    output logic                                            wr_rsp_ready_o,
    // Completion request
    output idn_pkg::idn_cpl_req_t                           cpl_o,
    output logic                                            cpl_valid_o,
    input  logic                                            cpl_ready_i
);

  idn_xor_rdo #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready_o),
      .abort_valid_i (abort_valid_i),
      .abort_tag_i   (abort_tag_i),
      .sgl_tag_o     (sgl_tag_o),
      .sgl_valid_o   (sgl_valid_o),
      .sgl_ready_i   (sgl_ready_i),
      .sgl_i         (sgl_i),
      .sgl_valid_i   (sgl_valid_i),
      .xrd_ctx_o     (xrd_ctx_o),
      .xrd_valid_o   (xrd_valid_o),
      .xrd_ready_i   (xrd_ready_i),
      .ro_i          (ro_i),
      .ro_data_i     (ro_data_i),
      .ro_valid_i    (ro_valid_i),
      .ro_ready_o    (ro_ready_o),
      .wr_req_o      (wr_req_o),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_dat_o      (wr_dat_o),
      .wr_dat_valid_o(wr_dat_valid_o),
      .wr_dat_ready_i(wr_dat_ready_i),
      .wr_rsp_i      (wr_rsp_i),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_ready_o(wr_rsp_ready_o),
      .cpl_o         (cpl_o),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_ready_i   (cpl_ready_i)
  );

endmodule
