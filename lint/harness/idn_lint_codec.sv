// idn_lint_codec: lint and elaboration top of the codec.
// Function: drives every input of idn_codec from a free-running LFSR through a wide shift
//   register and folds every output into one register, so nothing is optimized away.
// Latency, handshakes: none (not a functional wrapper).
`include "idn_typedefs.svh"

module idn_lint_codec (
    input  logic clk_i,
    input  logic rst_ni,
    output logic out_o
);
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned NP = CFG.NUM_LANES + 1;

  typedef struct packed {
    idn_pkg::idn_dec_job_t [NCH-1:0] dec_job;
    logic [NCH-1:0]                  dec_job_valid;
    idn_pkg::idn_enc_job_t           enc_job;
    logic                            enc_job_valid;
    logic [NP-1:0]                   buf_req_ready;
    buf_rsp_t [NP-1:0]               buf_rsp;
    logic [NP-1:0]                   buf_rsp_valid;
    logic                            sec_res_ready;
    logic                            enc_done_ready;
    idn_pkg::idn_ctl_t               ctl;
    logic                            abort_valid;
    idn_pkg::idn_tag_t               abort_tag;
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

  logic                   [NCH-1:0] dec_job_ready;
  logic                             enc_job_ready;
  buf_req_t               [ NP-1:0] buf_req;
  logic                   [ NP-1:0] buf_req_valid;
  idn_pkg::idn_sec_res_t            sec_res;
  logic                             sec_res_valid;
  idn_pkg::idn_enc_done_t           enc_done;
  logic                             enc_done_valid;

  idn_codec #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .syn_job_t(syn_job_t),
      .loc_job_t(loc_job_t),
      .err_blk_t(err_blk_t)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_job_i       (s.dec_job),
      .dec_job_valid_i (s.dec_job_valid),
      .dec_job_ready_o (dec_job_ready),
      .enc_job_i       (s.enc_job),
      .enc_job_valid_i (s.enc_job_valid),
      .enc_job_ready_o (enc_job_ready),
      .buf_req_o       (buf_req),
      .buf_req_valid_o (buf_req_valid),
      .buf_req_ready_i (s.buf_req_ready),
      .buf_rsp_i       (s.buf_rsp),
      .buf_rsp_valid_i (s.buf_rsp_valid),
      .sec_res_o       (sec_res),
      .sec_res_valid_o (sec_res_valid),
      .sec_res_ready_i (s.sec_res_ready),
      .enc_done_o      (enc_done),
      .enc_done_valid_o(enc_done_valid),
      .enc_done_ready_i(s.enc_done_ready),
      .ctl_i           (s.ctl),
      .abort_valid_i   (s.abort_valid),
      .abort_tag_i     (s.abort_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_o <= 1'b0;
    end else begin
      out_o <= ^{dec_job_ready, enc_job_ready, buf_req, buf_req_valid, sec_res, sec_res_valid,
                 enc_done, enc_done_valid};
    end
  end

endmodule
