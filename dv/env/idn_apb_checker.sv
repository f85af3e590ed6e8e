// idn_apb_checker: APB4 protocol checker on the block's register port (host clock). The
// agent's side: a setup phase is followed by an access phase, and the address, direction,
// data and strobes stay stable from setup to completion. The block's side: PREADY answers
// within WAIT_MAX cycles and PSLVERR is only meaningful with PREADY.
module idn_apb_checker #(
    parameter int unsigned WAIT_MAX = 200
) (
    input logic                  clk,
    input logic                  rst_n,
    input idn_pkg::idn_apb_req_t req,
    input idn_pkg::idn_apb_rsp_t rsp
);
  int unsigned wait_cnt;

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.psel && !req.penable |=> req.psel && req.penable)
  else $error("APB: setup phase not followed by an access phase");
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.psel && !(req.penable && rsp.pready) |=>
      $stable(
      req.paddr
  ) && $stable(
      req.pwrite
  ) && $stable(
      req.pwdata
  ) && $stable(
      req.pstrb
  ))
  else $error("APB: address, direction or data changed during a transfer");
  a_penable_psel :
  assert property (@(posedge clk) disable iff (!rst_n) req.penable |-> req.psel)
  else $error("APB: PENABLE without PSEL");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cnt <= 0;
    end else if (req.psel && req.penable && !rsp.pready) begin
      wait_cnt <= wait_cnt + 1;
      a_wait :
      assert (wait_cnt < WAIT_MAX)
      else $error("APB: no PREADY after %0d wait cycles", WAIT_MAX);
    end else begin
      wait_cnt <= 0;
    end
  end
endmodule
