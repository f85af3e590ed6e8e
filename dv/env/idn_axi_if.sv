// idn_axi_if: the block's AXI4 master port as seen by the memory model (host clock).
// The model drives rsp after the falling edge; every handshake of a rising edge is captured
// here with non-blocking assignments (payload included), so the model reads at the next
// falling edge exactly what was transferred, free of any race with the design's registers.
interface idn_axi_if (
    input logic clk,
    input logic rst_n
);
  idn_env_pkg::axi_req_t req;
  idn_env_pkg::axi_rsp_t rsp;

  // Handshakes of the last rising edge
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  ar_fire;
  logic                  r_fire;
  idn_env_pkg::axi_ax_t  aw_q;
  idn_env_pkg::axi_w_t   w_q;
  idn_env_pkg::axi_ax_t  ar_q;

  always @(posedge clk) begin
    aw_fire <= rst_n && req.aw_valid && rsp.aw_ready;
    w_fire  <= rst_n && req.w_valid && rsp.w_ready;
    b_fire  <= rst_n && rsp.b_valid && req.b_ready;
    ar_fire <= rst_n && req.ar_valid && rsp.ar_ready;
    r_fire  <= rst_n && rsp.r_valid && req.r_ready;
    aw_q    <= req.aw;
    w_q     <= req.w;
    ar_q    <= req.ar;
  end
endinterface
