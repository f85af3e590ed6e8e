// idn_lint_rec: lint and elaboration top of the recovery engine.
// Function: drives every input of idn_rec from a free-running LFSR through a wide shift
//   register and folds every output into one register, so nothing is optimized away.
// Latency, handshakes: none (not a functional wrapper).
`include "idn_typedefs.svh"

module idn_lint_rec (
    input  logic clk_i,
    input  logic rst_ni,
    output logic out_o
);
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  typedef struct packed {
    idn_pkg::idn_cmd_t                      cmd;
    logic                                   cmd_valid;
    idn_pkg::idn_dec_job_t [CFG.NUM_CH-1:0] dec_job;
    logic [CFG.NUM_CH-1:0]                  dec_land;
    idn_pkg::idn_sec_res_t                  sec_res;
    logic                                   sec_res_valid;
    idn_pkg::idn_op_ev_t                    ev;
    logic                                   ev_valid;
    idn_pkg::idn_dma_ev_t                   dma_ev;
    logic                                   dma_ev_valid;
    logic                                   deliver_ready;
    logic                                   free_ready;
    logic                                   retry_ready;
    logic                                   cb_ready;
    logic                                   cpl_req_ready;
    idn_pkg::idn_ctl_t                      ctl;
    logic                                   abort_valid;
    idn_pkg::idn_tag_t                      abort_tag;
  } stim_t;

  localparam int unsigned SW = $bits(stim_t);

  logic  [  63:0] lfsr_q;
  logic  [SW-1:0] shift_q;
  stim_t          s;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q  <= 64'h1;
      shift_q <= '0;
    end else begin
      lfsr_q  <= {lfsr_q[62:0], lfsr_q[63] ^ lfsr_q[62] ^ lfsr_q[60] ^ lfsr_q[59]};
      shift_q <= {shift_q[SW-2:0], lfsr_q[63]};
    end
  end

  assign s = stim_t'(shift_q);

  logic                     sec_res_ready;
  logic                     ev_ready;
  logic                     dma_ev_ready;
  idn_pkg::idn_deliver_t    deliver;
  logic                     deliver_valid;
  idn_pkg::idn_free_req_t   free;
  logic                     free_valid;
  idn_pkg::idn_retry_req_t  retry;
  logic                     retry_valid;
  idn_pkg::idn_cb_done_t    cb;
  logic                     cb_valid;
  idn_pkg::idn_cpl_req_t    cpl_req;
  logic                     cpl_req_valid;
  idn_pkg::idn_err_ev_t     err_ev;
  logic                     err_ev_valid;
  idn_pkg::idn_xor_poison_t xpoison;
  logic                     xpoison_valid;

  idn_rec #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_i          (s.cmd),
      .cmd_valid_i    (s.cmd_valid),
      .dec_job_i      (s.dec_job),
      .dec_land_i     (s.dec_land),
      .sec_res_i      (s.sec_res),
      .sec_res_valid_i(s.sec_res_valid),
      .sec_res_ready_o(sec_res_ready),
      .ev_i           (s.ev),
      .ev_valid_i     (s.ev_valid),
      .ev_ready_o     (ev_ready),
      .dma_ev_i       (s.dma_ev),
      .dma_ev_valid_i (s.dma_ev_valid),
      .dma_ev_ready_o (dma_ev_ready),
      .deliver_o      (deliver),
      .deliver_valid_o(deliver_valid),
      .deliver_ready_i(s.deliver_ready),
      .free_o         (free),
      .free_valid_o   (free_valid),
      .free_ready_i   (s.free_ready),
      .retry_o        (retry),
      .retry_valid_o  (retry_valid),
      .retry_ready_i  (s.retry_ready),
      .cb_o           (cb),
      .cb_valid_o     (cb_valid),
      .cb_ready_i     (s.cb_ready),
      .cpl_req_o      (cpl_req),
      .cpl_req_valid_o(cpl_req_valid),
      .cpl_req_ready_i(s.cpl_req_ready),
      .err_ev_o       (err_ev),
      .err_ev_valid_o (err_ev_valid),
      .ctl_i          (s.ctl),
      .abort_valid_i  (s.abort_valid),
      .abort_tag_i    (s.abort_tag),
      .xpoison_o      (xpoison),
      .xpoison_valid_o(xpoison_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_o <= 1'b0;
    end else begin
      out_o <= ^{sec_res_ready, ev_ready, dma_ev_ready, deliver, deliver_valid, free,
                 free_valid, retry, retry_valid, cb, cb_valid, cpl_req, cpl_req_valid, err_ev,
                 err_ev_valid, xpoison, xpoison_valid};
    end
  end

endmodule
