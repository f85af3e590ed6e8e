// idn_syn_axi_bridge: synthesis top of the AXI clock-domain bridge (idn_axi_bridge).
// Function: idn_axi_bridge with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_axi_bridge (wiring only).
module idn_syn_axi_bridge
  import idn_syn_pkg::*;
(
    // Host side: the block's AXI4 master port
    input  logic     clk_host_i,
    input  logic     rst_host_ni,
    output axi_req_t m_axi_req_o,
    input  axi_rsp_t m_axi_rsp_i,
    // Core side: from the AXI master
    input  logic     clk_core_i,
    input  logic     rst_core_ni,
    input  axi_req_t s_axi_req_i,
    output axi_rsp_t s_axi_rsp_o
);

  idn_axi_bridge #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_unit (
      .clk_host_i (clk_host_i),
      .rst_host_ni(rst_host_ni),
      .m_axi_req_o(m_axi_req_o),
      .m_axi_rsp_i(m_axi_rsp_i),
      .clk_core_i (clk_core_i),
      .rst_core_ni(rst_core_ni),
      .s_axi_req_i(s_axi_req_i),
      .s_axi_rsp_o(s_axi_rsp_o)
  );

endmodule
