// tb_idn_sched: die scheduler unit test top. Clock, the scheduler, its signal interface and
// the test object (see sched_test); the knobs come from plusargs.
module tb_idn_sched;
  import idn_sched_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) u_if (
      .clk(clk)
  );

  // Sequencer context room per die: the channel model takes operations at random (op_ready)
  // and holds no per-die context, so the room is a fixed pattern that drops every die's room
  // for 4 of every 64 cycles (staggered per die), without drawing from the random streams.
  // With +seq_room the room also falls while the channel model holds an operation of the die
  // behind the running one (the sequencer's pending register; seq_pend).
  logic [15:0] room_cyc;
  logic [NUM_DIES-1:0] seq_room;
  always_ff @(posedge clk) room_cyc <= room_cyc + 16'd1;
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++)
    seq_room[d] = (((room_cyc + 16'(13 * d)) % 64) >= 4) && !u_if.seq_pend[d];
  end

  idn_sched #(
      .CFG       (CFG),
      .CB_BOUND  (CB_BOUND),
      .LIVE_BOUND(LIVE_BOUND_MAX)
  ) u_dut (
      .cb_i              (u_if.cb),
      .cb_valid_i        (u_if.cb_valid),
      .cb_ready_o        (u_if.cb_ready),
      .clk_i             (clk),
      .rst_ni            (u_if.rst_n),
      .cmd_i             (u_if.cmd),
      .cmd_valid_i       (u_if.cmd_valid),
      .cmd_credit_o      (u_if.cmd_credit),
      .op_o              (u_if.op),
      .op_valid_o        (u_if.op_valid),
      .op_ready_i        (u_if.op_ready),
      .seq_room_i        (seq_room),
      .op_ev_i           (u_if.op_ev),
      .op_ev_valid_i     (u_if.op_ev_valid),
      .land_i            ('0),
      .rec_ev_o          (u_if.rec_ev),
      .rec_ev_valid_o    (u_if.rec_ev_valid),
      .rec_ev_ready_i    (u_if.rec_ev_ready),
      .retry_i           (u_if.retry),
      .retry_valid_i     (u_if.retry_valid),
      .retry_ready_o     (u_if.retry_ready),
      .res_req_o         (u_if.res_req),
      .res_req_valid_o   (u_if.res_req_valid),
      .res_req_ready_i   (u_if.res_req_ready),
      .res_rsp_i         (u_if.res_rsp),
      .res_rsp_valid_i   (u_if.res_rsp_valid),
      .res_rsp_ready_o   (u_if.res_rsp_ready),
      .buf_free_i        (u_if.buf_free),
      .buf_prog_room_i   (u_if.buf_prog_room),
      .res_rel_o         (u_if.res_rel),
      .res_rel_valid_o   (u_if.res_rel_valid),
      .res_rel_ready_i   (u_if.res_rel_ready),
      .prog_fetch_o      (u_if.prog_fetch),
      .prog_fetch_valid_o(u_if.prog_fetch_valid),
      .prog_fetch_ready_i(u_if.prog_fetch_ready),
      .prog_ready_tag_i  (u_if.prog_ready_tag),
      .prog_ready_valid_i(u_if.prog_ready_valid),
      .prog_ready_err_i  (u_if.prog_ready_err),
      .ctl_i             (u_if.ctl),
      .abort_valid_i     (u_if.abort_valid),
      .abort_tag_i       (u_if.abort_tag)
  );

  sched_test t;

  initial begin
    u_if.rst_n = 1'b0;
    t = new(u_if);
    t.run();
  end

  // Liveness: the die engines count, per entry, the cycles it waits while its channel is not
  // in reset (the scheduler's liveness rule; their own assertion holds the largest bound of
  // the configuration); each entry is checked here against the bound of this test's kind.
  localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + idn_sched_pkg::SCH_INFL;
  longint unsigned live_max_q[NUM_DIES][N_ENT];  // longest wait seen, per entry

  for (genvar d = 0; d < NUM_DIES; d++) begin : g_live_die
    for (genvar i = 0; i < N_ENT; i++) begin : g_live_ent
      initial live_max_q[d][i] = 0;
      always @(posedge clk) begin
        if (u_if.rst_n && (t != null)) begin
          if (longint'(u_dut.g_die[d].u_die.u_ent.g_live[i].wait_q) >= t.cfg.live)
            t.sb.fail($sformatf(
                      "liveness: die %0d entry %0d waited %0d cycles (bound %0d)",
                      d,
                      i,
                      u_dut.g_die[d].u_die.u_ent.g_live[i].wait_q,
                      t.cfg.live
                      ));
          if (longint'(u_dut.g_die[d].u_die.u_ent.g_live[i].wait_q) > live_max_q[d][i])
            live_max_q[d][i] <= longint'(u_dut.g_die[d].u_die.u_ent.g_live[i].wait_q);
        end
      end
    end
  end

  final begin
    longint unsigned m = 0;
    foreach (live_max_q[d, i]) if (live_max_q[d][i] > m) m = live_max_q[d][i];
    if (t != null)
      $display("sched: liveness bound %0d cycles, longest entry wait %0d cycles", t.cfg.live, m);
  end
endmodule
