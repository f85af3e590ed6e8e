// idn_lint_sched: lint and elaboration top of the die scheduler.
// Function: drives every input of idn_sched from a free-running LFSR through a wide shift
//   register and folds every output into one register, so nothing is optimized away.
// Latency, handshakes: none (not a functional wrapper).
`include "idn_typedefs.svh"

module idn_lint_sched (
    input  logic clk_i,
    input  logic rst_ni,
    output logic out_o
);
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)
  localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH;

  typedef struct packed {
    idn_pkg::idn_cmd_t                    cmd;
    logic                                 cmd_valid;
    logic [CFG.NUM_CH-1:0]                op_ready;
    logic [NUM_DIES-1:0]                  seq_room;
    idn_pkg::idn_op_ev_t [CFG.NUM_CH-1:0] op_ev;
    logic [CFG.NUM_CH-1:0]                op_ev_valid;
    logic [CFG.NUM_CH-1:0]                land;
    logic                                 rec_ev_ready;
    idn_pkg::idn_retry_req_t              retry;
    logic                                 retry_valid;
    logic                                 res_req_ready;
    idn_pkg::idn_res_rsp_t                res_rsp;
    logic                                 res_rsp_valid;
    logic [idn_pkg::IDN_SLOT_W:0]         buf_free;
    logic [idn_pkg::IDN_SLOT_W:0]         buf_prog_room;
    logic                                 res_rel_ready;
    logic                                 prog_fetch_ready;
    idn_pkg::idn_tag_t                    prog_ready_tag;
    logic                                 prog_ready_valid;
    logic                                 prog_ready_err;
    idn_pkg::idn_cb_done_t                cb;
    logic                                 cb_valid;
    idn_pkg::idn_ctl_t                    ctl;
    logic                                 abort_valid;
    idn_pkg::idn_tag_t                    abort_tag;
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

  logic                     [  NUM_DIES-1:0] cmd_credit;
  idn_pkg::idn_op_t         [CFG.NUM_CH-1:0] op;
  logic                     [CFG.NUM_CH-1:0] op_valid;
  idn_pkg::idn_op_ev_t                       rec_ev;
  logic                                      rec_ev_valid;
  logic                                      retry_ready;
  idn_pkg::idn_res_req_t                     res_req;
  logic                                      res_req_valid;
  logic                                      res_rsp_ready;
  idn_pkg::idn_res_rel_t                     res_rel;
  logic                                      res_rel_valid;
  idn_pkg::idn_prog_fetch_t                  prog_fetch;
  logic                                      prog_fetch_valid;
  logic                                      cb_ready;

  idn_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_i             (s.cmd),
      .cmd_valid_i       (s.cmd_valid),
      .cmd_credit_o      (cmd_credit),
      .op_o              (op),
      .op_valid_o        (op_valid),
      .op_ready_i        (s.op_ready),
      .seq_room_i        (s.seq_room),
      .op_ev_i           (s.op_ev),
      .op_ev_valid_i     (s.op_ev_valid),
      .land_i            (s.land),
      .rec_ev_o          (rec_ev),
      .rec_ev_valid_o    (rec_ev_valid),
      .rec_ev_ready_i    (s.rec_ev_ready),
      .retry_i           (s.retry),
      .retry_valid_i     (s.retry_valid),
      .retry_ready_o     (retry_ready),
      .res_req_o         (res_req),
      .res_req_valid_o   (res_req_valid),
      .res_req_ready_i   (s.res_req_ready),
      .res_rsp_i         (s.res_rsp),
      .res_rsp_valid_i   (s.res_rsp_valid),
      .res_rsp_ready_o   (res_rsp_ready),
      .buf_free_i        (s.buf_free),
      .buf_prog_room_i   (s.buf_prog_room),
      .res_rel_o         (res_rel),
      .res_rel_valid_o   (res_rel_valid),
      .res_rel_ready_i   (s.res_rel_ready),
      .prog_fetch_o      (prog_fetch),
      .prog_fetch_valid_o(prog_fetch_valid),
      .prog_fetch_ready_i(s.prog_fetch_ready),
      .prog_ready_tag_i  (s.prog_ready_tag),
      .prog_ready_valid_i(s.prog_ready_valid),
      .prog_ready_err_i  (s.prog_ready_err),
      .cb_i              (s.cb),
      .cb_valid_i        (s.cb_valid),
      .cb_ready_o        (cb_ready),
      .ctl_i             (s.ctl),
      .abort_valid_i     (s.abort_valid),
      .abort_tag_i       (s.abort_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_o <= 1'b0;
    end else begin
      out_o <= ^{cmd_credit, op, op_valid, rec_ev, rec_ev_valid, retry_ready, res_req,
                 res_req_valid, res_rsp_ready, prog_fetch, prog_fetch_valid, res_rel,
                 res_rel_valid, cb_ready};
    end
  end

endmodule
