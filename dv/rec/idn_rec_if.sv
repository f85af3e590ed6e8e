// idn_rec_if: signals of the recovery engine unit bench.
// Function: every port of idn_rec (decode-job landings of CFG.NUM_CH channels), the reset,
//   the cycle counter and the end flag.
// Latency, handshakes: none (signals only).
interface idn_rec_if (
    input logic clk
);
  import idn_pkg::*;
  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;

  logic                             rst_n;
  longint unsigned                  cycle;
  logic                             test_done;
  idn_cmd_t                         cmd;
  logic                             cmd_valid;
  idn_dec_job_t    [CFG.NUM_CH-1:0] dec_job;
  logic            [CFG.NUM_CH-1:0] dec_land;
  idn_sec_res_t                     sec_res;
  logic                             sec_res_valid;
  logic                             sec_res_ready;
  idn_op_ev_t                       ev;
  logic                             ev_valid;
  logic                             ev_ready;
  idn_dma_ev_t                      dma_ev;
  logic                             dma_ev_valid;
  logic                             dma_ev_ready;
  idn_deliver_t                     deliver;
  logic                             deliver_valid;
  logic                             deliver_ready;
  idn_free_req_t                    free;
  logic                             free_valid;
  logic                             free_ready;
  idn_retry_req_t                   retry;
  logic                             retry_valid;
  logic                             retry_ready;
  idn_cb_done_t                     cb;
  logic                             cb_valid;
  logic                             cb_ready;
  idn_cpl_req_t                     cpl;
  logic                             cpl_valid;
  logic                             cpl_ready;
  idn_err_ev_t                      err_ev;
  logic                             err_ev_valid;
  idn_ctl_t                         ctl;
  logic                             abort_valid;
  idn_tag_t                         abort_tag;
  idn_xor_poison_t                  xpoison;
  logic                             xpoison_valid;
endinterface
