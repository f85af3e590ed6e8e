// idn_top_flat: idn_top with flat AXI4, APB4 and NAND PHY ports.
// Function: declares the configuration's struct types, packs the flat ports into them and
//   instantiates idn_top. The shipped tops idn_top_datacenter and idn_top_boot instantiate
//   this module with their configuration.
// Latency: none added (wiring only).
// Handshakes: AXI4 and APB4 on the host ports, the NAND PHY interface per channel.
`include "idn_typedefs.svh"
module idn_top_flat #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER
) (
    // Clocks and resets
    input logic clk_host_i,
    input logic rst_host_ni,
    input logic clk_core_i,
    input logic rst_core_ni,
    // AXI4 master (clk_host)
    output logic [CFG.AXI_IDW-1:0] m_axi_awid_o,
    output logic [CFG.AXI_AW-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic m_axi_awvalid_o,
    output logic [CFG.AXI_DW-1:0] m_axi_wdata_o,
    output logic [CFG.AXI_DW/8-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic m_axi_wvalid_o,
    output logic m_axi_bready_o,
    output logic [CFG.AXI_IDW-1:0] m_axi_arid_o,
    output logic [CFG.AXI_AW-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    output logic m_axi_arvalid_o,
    output logic m_axi_rready_o,
    input logic m_axi_awready_i,
    input logic m_axi_wready_i,
    input logic [CFG.AXI_IDW-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i,
    input logic m_axi_arready_i,
    input logic [CFG.AXI_IDW-1:0] m_axi_rid_i,
    input logic [CFG.AXI_DW-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic m_axi_rvalid_i,
    // APB4 slave (clk_host)
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [2:0] apb_pprot_i,
    input logic [idn_pkg::IDN_APB_AW-1:0] apb_paddr_i,
    input logic [idn_pkg::IDN_APB_DW-1:0] apb_pwdata_i,
    input logic [3:0] apb_pstrb_i,
    output logic apb_pready_o,
    output logic apb_pslverr_o,
    output logic [idn_pkg::IDN_APB_DW-1:0] apb_prdata_o,
    // NAND PHY interface, one entry per channel (clk_core)
    output logic [CFG.NUM_CH-1:0][CFG.DIES_PER_CH-1:0] phy_ce_n_o,
    output logic [CFG.NUM_CH-1:0] phy_cle_o,
    output logic [CFG.NUM_CH-1:0] phy_ale_o,
    output logic [CFG.NUM_CH-1:0][CFG.PHY_BEATS-1:0] phy_we_o,
    output logic [CFG.NUM_CH-1:0][CFG.PHY_BEATS-1:0] phy_re_o,
    output logic [CFG.NUM_CH-1:0] phy_dq_oe_o,
    output logic [CFG.NUM_CH-1:0] phy_dqs_oe_o,
    output logic [CFG.NUM_CH-1:0] phy_dqs_gate_o,
    output logic [CFG.NUM_CH-1:0][CFG.PHY_BEATS-1:0][7:0] phy_dq_out_o,
    input logic [CFG.NUM_CH-1:0][CFG.DIES_PER_CH-1:0] phy_rb_n_i,
    input logic [CFG.NUM_CH-1:0][CFG.PHY_BEATS-1:0] phy_dq_valid_i,
    input logic [CFG.NUM_CH-1:0][CFG.PHY_BEATS-1:0][7:0] phy_dq_in_i,
    // Interrupts (clk_host)
    output logic irq_cpl_o,
    output logic irq_err_o
);
  `IDN_TYPEDEFS(CFG)

  axi_req_t                               axi_req;
  axi_rsp_t                               axi_rsp;
  idn_pkg::idn_apb_req_t                  apb_req;
  idn_pkg::idn_apb_rsp_t                  apb_rsp;
  phy_req_t              [CFG.NUM_CH-1:0] phy_req;
  phy_rsp_t              [CFG.NUM_CH-1:0] phy_rsp;

  assign m_axi_awid_o = axi_req.aw.id;
  assign m_axi_awaddr_o = axi_req.aw.addr;
  assign m_axi_awlen_o = axi_req.aw.len;
  assign m_axi_awsize_o = axi_req.aw.size;
  assign m_axi_awburst_o = axi_req.aw.burst;
  assign m_axi_awcache_o = axi_req.aw.cache;
  assign m_axi_awprot_o = axi_req.aw.prot;
  assign m_axi_awvalid_o = axi_req.aw_valid;
  assign m_axi_wdata_o = axi_req.w.data;
  assign m_axi_wstrb_o = axi_req.w.strb;
  assign m_axi_wlast_o = axi_req.w.last;
  assign m_axi_wvalid_o = axi_req.w_valid;
  assign m_axi_bready_o = axi_req.b_ready;
  assign m_axi_arid_o = axi_req.ar.id;
  assign m_axi_araddr_o = axi_req.ar.addr;
  assign m_axi_arlen_o = axi_req.ar.len;
  assign m_axi_arsize_o = axi_req.ar.size;
  assign m_axi_arburst_o = axi_req.ar.burst;
  assign m_axi_arcache_o = axi_req.ar.cache;
  assign m_axi_arprot_o = axi_req.ar.prot;
  assign m_axi_arvalid_o = axi_req.ar_valid;
  assign m_axi_rready_o = axi_req.r_ready;
  assign axi_rsp.aw_ready = m_axi_awready_i;
  assign axi_rsp.w_ready = m_axi_wready_i;
  assign axi_rsp.b.id = m_axi_bid_i;
  assign axi_rsp.b.resp = m_axi_bresp_i;
  assign axi_rsp.b_valid = m_axi_bvalid_i;
  assign axi_rsp.ar_ready = m_axi_arready_i;
  assign axi_rsp.r.id = m_axi_rid_i;
  assign axi_rsp.r.data = m_axi_rdata_i;
  assign axi_rsp.r.resp = m_axi_rresp_i;
  assign axi_rsp.r.last = m_axi_rlast_i;
  assign axi_rsp.r_valid = m_axi_rvalid_i;
  assign apb_req.psel = apb_psel_i;
  assign apb_req.penable = apb_penable_i;
  assign apb_req.pwrite = apb_pwrite_i;
  assign apb_req.pprot = apb_pprot_i;
  assign apb_req.paddr = apb_paddr_i;
  assign apb_req.pwdata = apb_pwdata_i;
  assign apb_req.pstrb = apb_pstrb_i;
  assign apb_pready_o = apb_rsp.pready;
  assign apb_pslverr_o = apb_rsp.pslverr;
  assign apb_prdata_o = apb_rsp.prdata;

  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_phy
    assign phy_ce_n_o[c] = phy_req[c].ce_n;
    assign phy_cle_o[c] = phy_req[c].cle;
    assign phy_ale_o[c] = phy_req[c].ale;
    assign phy_we_o[c] = phy_req[c].we;
    assign phy_re_o[c] = phy_req[c].re;
    assign phy_dq_oe_o[c] = phy_req[c].dq_oe;
    assign phy_dqs_oe_o[c] = phy_req[c].dqs_oe;
    assign phy_dqs_gate_o[c] = phy_req[c].dqs_gate;
    assign phy_dq_out_o[c] = phy_req[c].dq;
    assign phy_rsp[c].rb_n = phy_rb_n_i[c];
    assign phy_rsp[c].dq_valid = phy_dq_valid_i[c];
    assign phy_rsp[c].dq = phy_dq_in_i[c];
  end

  idn_top #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .phy_req_t (phy_req_t),
      .phy_rsp_t (phy_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t),
      .syn_job_t (syn_job_t),
      .loc_job_t (loc_job_t),
      .err_blk_t (err_blk_t)
  ) u_top (
      .clk_host_i (clk_host_i),
      .rst_host_ni(rst_host_ni),
      .clk_core_i (clk_core_i),
      .rst_core_ni(rst_core_ni),
      .m_axi_req_o(axi_req),
      .m_axi_rsp_i(axi_rsp),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .phy_req_o  (phy_req),
      .phy_rsp_i  (phy_rsp),
      .irq_cpl_o  (irq_cpl_o),
      .irq_err_o  (irq_err_o)
  );

endmodule
