// lane_if: signals of one codec lane, for the lane testbench classes.
// Function: clock, reset and every port of idn_lane with the types of the configuration
//   selected by the IDN_CFG define.
`include "idn_typedefs.svh"

interface lane_if (
    input logic clk,
    input logic rst_n
);
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  idn_codec_pkg::idn_lane_job_t job;
  logic                         job_valid;
  logic                         job_ready;
  buf_req_t                     buf_req;
  logic                         buf_req_valid;
  logic                         buf_req_ready;
  buf_rsp_t                     buf_rsp;
  logic                         buf_rsp_valid;
  syn_job_t                     syn;
  logic                         syn_valid;
  logic                         syn_ready;
  idn_pkg::idn_enc_done_t       enc_done;
  logic                         enc_done_valid;
  logic                         enc_done_ready;
  // White-box probe for the latency measurement: last decode block into the sections.
  logic                         probe_last_blk;
endinterface
