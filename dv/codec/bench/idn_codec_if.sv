// idn_codec_if: every port of idn_codec for the bench models. Drivers change inputs at the
// falling clock edge and sample one time unit later; the value sampled then holds at the
// next rising edge, where the transfer happens. cycle counts rising edges.
interface idn_codec_if (
    input logic clk
);
  import idn_pkg::*;
  import idn_codec_tb_types_pkg::*;

  logic                      rst_n;
  longint                    cycle;
  // decode jobs, one port per channel
  idn_dec_job_t  [  NCH-1:0] dec_job;
  logic          [  NCH-1:0] dec_job_valid;
  logic          [  NCH-1:0] dec_job_ready;
  // encode jobs
  idn_enc_job_t              enc_job;
  logic                      enc_job_valid;
  logic                      enc_job_ready;
  // buffer client ports: lanes, then the correction unit
  buf_req_t      [NPORT-1:0] buf_req;
  logic          [NPORT-1:0] buf_req_valid;
  logic          [NPORT-1:0] buf_req_ready;
  buf_rsp_t      [NPORT-1:0] buf_rsp;
  logic          [NPORT-1:0] buf_rsp_valid;
  // results
  idn_sec_res_t              sec_res;
  logic                      sec_res_valid;
  logic                      sec_res_ready;
  idn_enc_done_t             enc_done;
  logic                      enc_done_valid;
  logic                      enc_done_ready;
  // control
  idn_ctl_t                  ctl;
  logic                      abort_valid;
  idn_tag_t                  abort_tag;
endinterface
