// tb_axi_if: signals between the AXI master testbench and the unit (core clock).
// Function: AXI4 request/response and the memory client ports.
// Latency, handshakes: none.
interface tb_axi_if (
    input logic clk
);
  import tb_axi_pkg::*;
  logic                 rst_n;
  axi_req_t             axi_req;
  axi_rsp_t             axi_rsp;
  mem_req_t  [N_RD-1:0] rd_req;
  logic      [N_RD-1:0] rd_req_valid;
  logic      [N_RD-1:0] rd_req_ready;
  mem_rdat_t [N_RD-1:0] rd_dat;
  logic      [N_RD-1:0] rd_dat_valid;
  logic      [N_RD-1:0] rd_dat_ready;
  mem_req_t  [N_WR-1:0] wr_req;
  logic      [N_WR-1:0] wr_req_valid;
  logic      [N_WR-1:0] wr_req_ready;
  mem_wdat_t [N_WR-1:0] wr_dat;
  logic      [N_WR-1:0] wr_dat_valid;
  logic      [N_WR-1:0] wr_dat_ready;
  mem_wrsp_t [N_WR-1:0] wr_rsp;
  logic      [N_WR-1:0] wr_rsp_valid;
  logic      [N_WR-1:0] wr_rsp_ready;
endinterface
