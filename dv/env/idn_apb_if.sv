// idn_apb_if: the block's APB4 register port as seen by the APB agent (host clock). The
// agent drives req after the falling edge; the completion of an access phase at a rising
// edge is captured here with its read data and error.
interface idn_apb_if (
    input logic clk,
    input logic rst_n
);
  idn_pkg::idn_apb_req_t        req;
  idn_pkg::idn_apb_rsp_t        rsp;

  logic                         done;
  logic                  [31:0] rdata_q;
  logic                         slverr_q;

  always @(posedge clk) begin
    done     <= rst_n && req.psel && req.penable && rsp.pready;
    rdata_q  <= rsp.prdata;
    slverr_q <= rsp.pslverr;
  end
endinterface
