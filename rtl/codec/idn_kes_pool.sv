// idn_kes_pool: key equation solver pool with its dispatcher.
// Function: NUM_SOLVERS idn_kes solvers. The dispatcher hands each sector with nonzero
//   syndromes to the lowest-numbered idle solver; every sector carries its own t and
//   context, so t may change on every sector while earlier ones are still solving. The
//   results leave through a round-robin arbiter in the order they finish, not in arrival
//   order; they are matched downstream by their context (slot).
// Latency: syn_i accept to loc_valid_o t*P + 2 cycles when the output is free (see idn_kes);
//   no cycle is added by the dispatcher or the output arbiter.
// Handshakes: syn_i valid/ready (ready while any solver is idle); loc_o valid/ready, the
//   grant is held until accepted so the payload is stable.
module idn_kes_pool #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type syn_job_t = logic,
    parameter type loc_job_t = logic
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // Sectors with nonzero syndromes
    input  syn_job_t syn_i,
    input  logic     syn_valid_i,
    output logic     syn_ready_o,
    // Reversed locators, out of order
    output loc_job_t loc_o,
    output logic     loc_valid_o,
    input  logic     loc_ready_i
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_kes_pool: illegal configuration");
  end

  localparam int unsigned NS = CFG.NUM_SOLVERS;
  localparam int unsigned IDX_W = (NS > 1) ? $clog2(NS) : 1;

  if (NS < 1) begin : g_check_ns
    $fatal(1, "idn_kes_pool: at least one solver");
  end

  logic     [   NS-1:0] idle;
  logic     [   NS-1:0] disp;  // one-hot: solver that takes the offered sector
  loc_job_t             res                                                    [NS];
  logic     [   NS-1:0] res_valid;
  logic     [   NS-1:0] res_ready;
  logic     [   NS-1:0] gnt;
  logic     [IDX_W-1:0] gnt_idx;

  // Dispatcher: lowest idle solver
  assign disp        = idle & (~idle + NS'(1));
  assign syn_ready_o = (idle != '0);

  for (genvar k = 0; k < NS; k++) begin : g_solver
    idn_kes #(
        .CFG      (CFG),
        .syn_job_t(syn_job_t),
        .loc_job_t(loc_job_t)
    ) u_kes (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .syn_i      (syn_i),
        .syn_valid_i(syn_valid_i && disp[k]),
        .syn_ready_o(idle[k]),
        .loc_o      (res[k]),
        .loc_valid_o(res_valid[k]),
        .loc_ready_i(res_ready[k])
    );
    assign res_ready[k] = gnt[k] && loc_ready_i;
  end

  // Output arbiter: results in finishing order
  idn_rr_arb #(
      .N(NS)
  ) u_out_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (res_valid),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (loc_ready_i && loc_valid_o),
      .lock_i   (1'b0)
  );

  assign loc_valid_o = (gnt != '0);
  assign loc_o       = res[gnt_idx];

`ifndef SYNTHESIS
  a_disp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(disp));
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~res_valid) == '0);
  a_loc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loc_valid_o && !loc_ready_i |=> loc_valid_o && $stable(
      loc_o
  ));
  // Sectors in equal sectors out: every accepted sector is in exactly one solver
  int unsigned n_in_q;
  int unsigned n_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_in_q  <= 0;
      n_out_q <= 0;
    end else begin
      n_in_q  <= n_in_q + 32'(syn_valid_i && syn_ready_o);
      n_out_q <= n_out_q + 32'(loc_valid_o && loc_ready_i);
    end
  end
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) n_in_q - n_out_q <= 2 * NS);
`endif

endmodule
