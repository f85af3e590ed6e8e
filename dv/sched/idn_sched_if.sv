// idn_sched_if: signals of one idn_sched instance, for the scheduler unit test.
interface idn_sched_if #(
    parameter int unsigned NCH = 2,
    parameter int unsigned ND  = 4
) (
    input logic clk
);
  logic                                             rst_n;
  idn_pkg::idn_cmd_t                                cmd;
  logic                                             cmd_valid;
  logic                     [               ND-1:0] cmd_credit;
  logic                     [               ND-1:0] seq_pend;  // channel model: die's op pending
  idn_pkg::idn_op_t         [              NCH-1:0] op;
  logic                     [              NCH-1:0] op_valid;
  logic                     [              NCH-1:0] op_ready;
  idn_pkg::idn_op_ev_t      [              NCH-1:0] op_ev;
  logic                     [              NCH-1:0] op_ev_valid;
  idn_pkg::idn_op_ev_t                              rec_ev;
  logic                                             rec_ev_valid;
  logic                                             rec_ev_ready;
  idn_pkg::idn_retry_req_t                          retry;
  logic                                             retry_valid;
  logic                                             retry_ready;
  idn_pkg::idn_res_req_t                            res_req;
  logic                                             res_req_valid;
  logic                                             res_req_ready;
  idn_pkg::idn_res_rsp_t                            res_rsp;
  logic                                             res_rsp_valid;
  logic                                             res_rsp_ready;
  logic                     [idn_pkg::IDN_SLOT_W:0] buf_free;
  logic                     [idn_pkg::IDN_SLOT_W:0] buf_prog_room;
  idn_pkg::idn_res_rel_t                            res_rel;
  logic                                             res_rel_valid;
  logic                                             res_rel_ready;
  idn_pkg::idn_prog_fetch_t                         prog_fetch;
  logic                                             prog_fetch_valid;
  logic                                             prog_fetch_ready;
  idn_pkg::idn_tag_t                                prog_ready_tag;
  logic                                             prog_ready_valid;
  logic                                             prog_ready_err;
  idn_pkg::idn_ctl_t                                ctl;
  logic                                             abort_valid;
  idn_pkg::idn_tag_t                                abort_tag;
  idn_pkg::idn_cb_done_t                            cb;
  logic                                             cb_valid;
  logic                                             cb_ready;
endinterface
