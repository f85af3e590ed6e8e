// idn_phy_if: the NAND PHY interface of one channel (phy_req_t from the controller,
// phy_rsp_t to it) in the core clock domain, for the PHY model. rb_n is driven
// asynchronously by the model; dq_valid and dq_in change at the falling clock edge.
interface idn_phy_if (
    input logic clk,
    input logic rst_n
);
  idn_nand_pkg::phy_req_t req;
  idn_nand_pkg::phy_rsp_t rsp;
  logic [idn_nand_pkg::ND-1:0] rb_n;
  logic [idn_nand_pkg::NB-1:0] dq_valid;
  logic [idn_nand_pkg::NB-1:0][7:0] dq_in;

  assign rsp.rb_n = rb_n;
  assign rsp.dq_valid = dq_valid;
  assign rsp.dq = dq_in;
endinterface
