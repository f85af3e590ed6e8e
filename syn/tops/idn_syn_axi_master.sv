// idn_syn_axi_master: synthesis top of the AXI master (idn_axi_master) with the two read
//   and two write clients of the top level.
// Function: idn_axi_master with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_axi_master (wiring only).
module idn_syn_axi_master
  import idn_syn_pkg::*;
#(
    localparam int unsigned N_RD = 2,
    localparam int unsigned N_WR = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Read clients
    input  mem_req_t  [N_RD-1:0] rd_req_i,
    input  logic      [N_RD-1:0] rd_req_valid_i,
    output logic      [N_RD-1:0] rd_req_ready_o,
    output mem_rdat_t [N_RD-1:0] rd_dat_o,
    output logic      [N_RD-1:0] rd_dat_valid_o,
    input  logic      [N_RD-1:0] rd_dat_ready_i,
    // Write clients
    input  mem_req_t  [N_WR-1:0] wr_req_i,
    input  logic      [N_WR-1:0] wr_req_valid_i,
    output logic      [N_WR-1:0] wr_req_ready_o,
    input  mem_wdat_t [N_WR-1:0] wr_dat_i,
    input  logic      [N_WR-1:0] wr_dat_valid_i,
    output logic      [N_WR-1:0] wr_dat_ready_o,
    output mem_wrsp_t [N_WR-1:0] wr_rsp_o,
    output logic      [N_WR-1:0] wr_rsp_valid_o,
    input  logic      [N_WR-1:0] wr_rsp_ready_i,
    // AXI4 (to the core side of the bridge)
    output axi_req_t             axi_req_o,
    input  axi_rsp_t             axi_rsp_i
);

  idn_axi_master #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .N_RD      (N_RD),
      .N_WR      (N_WR)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_req_i      (rd_req_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_dat_o      (rd_dat_o),
      .rd_dat_valid_o(rd_dat_valid_o),
      .rd_dat_ready_i(rd_dat_ready_i),
      .wr_req_i      (wr_req_i),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .wr_dat_i      (wr_dat_i),
      .wr_dat_valid_i(wr_dat_valid_i),
      .wr_dat_ready_o(wr_dat_ready_o),
      .wr_rsp_o      (wr_rsp_o),
      .wr_rsp_valid_o(wr_rsp_valid_o),
      .wr_rsp_ready_i(wr_rsp_ready_i),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i)
  );

endmodule
