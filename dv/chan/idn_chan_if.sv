// idn_chan_if: every port of one channel (idn_chan) except the NAND PHY interface, for the
// channel testbench models: operations and events, the buffer client port, the next-slot
// lookup, the program-slot free port, decode jobs, control, abort and the DQ-busy level.
// Testbench drivers change inputs at the falling clock edge and sample one time unit later.
interface idn_chan_if (
    input logic clk,
    input logic rst_n
);
  import idn_pkg::*;

  idn_op_t                op;
  logic                   op_valid;
  logic                   op_ready;
  idn_op_ev_t             op_ev;
  logic                   op_ev_valid;
  idn_nand_pkg::buf_req_t buf_req;
  logic                   buf_req_valid;
  logic                   buf_req_ready;
  idn_nand_pkg::buf_rsp_t buf_rsp;
  logic                   buf_rsp_valid;
  idn_slot_t              nxt_slot;
  logic                   nxt_slot_valid;
  logic                   nxt_slot_ready;
  idn_slot_t              nxt_rsp;
  logic                   nxt_rsp_valid;
  idn_free_req_t          free;
  logic                   free_valid;
  logic                   free_ready;
  idn_dec_job_t           dec_job;
  logic                   dec_job_valid;
  logic                   dec_job_ready;
  idn_ctl_t               ctl;
  logic                   abort_valid;
  idn_tag_t               abort_tag;
  logic                   dq_busy;
  logic                   tb_rst_req;  // testbench: assert the channel reset
endinterface
