// chan_dec_room: dropped decode jobs written back to back against a nearly full decode job
// queue (PHY adapter chapter, Receive path: a word carrying a decode job is loaded into the
// buffer request only with an entry of the four-entry job queue left for it). The codec
// takes no job while the queue fills. Round 1: a read of three sectors on die 1 leaves three
// jobs queued, then a two-plane read of die 0 with holes in its mask (one command, sector 3
// of plane 0 and sector 1 of plane 1) is aborted in its tR: both sectors are discarded and
// their drop descriptors become two single-word job writes back to back, with one entry
// free (the buffer takes no word while they queue). Round 2: a two-plane read of every
// sector of die 0 aborted in its tR with the queue empty: more job writes back to back than
// the queue holds. Then the codec takes jobs again. Expected (sequencer chapter, Abort by
// tag): every selected sector gets exactly one decode job (the discarded ones dropped), the
// read of die 1 is decoded right, the aborted reads end, and later reads and programs on
// every die run clean; no assertion.
class idn_chan_test_dec_room extends idn_chan_test;
  localparam int unsigned HOLD = 3000;  // cycles the codec takes no job after the abort

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // Aborts r, one command of both planes, once its die is in tR, holds the buffer until
  // 1,000 cycles after the tR and the codec for HOLD more cycles.
  task automatic abort_in_tr(idn_chan_op_rec r);
    longint t0 = env.cyc;
    while (!(env.phy.die[r.op.ldie].arr_busy &&
             env.phy.die[r.op.ldie].arr_kind == idn_nand_die::A_READ) && env.cyc - t0 < 200000)
      @(negedge env.vif.clk);
    if (env.cyc - t0 >= 200000) env.err($sformatf("%s: tR never started", r.str()));
    repeat (300) @(negedge env.vif.clk);
    // The sectors are discarded once the tR has ended. The buffer takes no word until 1,000
    // cycles after that, so their drop descriptors queue up and then go to the buffer one
    // per cycle.
    env.bufm.p_ready = 0;
    env.abort(r.op.tag[0]);
    t0 = env.cyc;
    while (env.phy.die[r.op.ldie].arr_busy && env.cyc - t0 < 200000) @(negedge env.vif.clk);
    repeat (1000) @(negedge env.vif.clk);
    env.bufm.p_ready = 100;
    repeat (HOLD) @(negedge env.vif.clk);
  endtask

  task automatic check_aborted(idn_chan_op_rec r);
    if (r.n_jobs != r.nsect || r.n_drop != r.nsect)
      env.err($sformatf(
              "%s: %0d decode jobs (%0d dropped) for %0d discarded sectors",
              r.str(),
              r.n_jobs,
              r.n_drop,
              r.nsect
              ));
  endtask

  virtual task body();
    idn_chan_op_rec r1, a1, a2;
    idn_pkg::idn_smask_t holes;
    int unsigned rd = (ND > 1) ? 1 : 0;
    env.max_out = 2;
    env.bufm.p_ready = 100;
    env.phy.die[0].t_r = 20000;
    // Round 1: three jobs queued, then two drop descriptors back to back.
    env.dsink.p_ready = 0;
    fill_page(rd, 40, 0, 1);
    r1 = mk_read(rd, 2'b01, 40, 1, idn_pkg::idn_smask_t'(32'h0000_0007));
    env.issue(r1);
    while (r1.n_dd == 0) @(negedge env.vif.clk);
    repeat (200) @(negedge env.vif.clk);
    holes = '0;
    holes[3] = 1'b1;
    holes[IDN_SPP_MAX+1] = 1'b1;
    fill_page(0, 41, 0, 1);
    fill_page(0, 41, 1, 1);
    a1 = mk_read(0, 2'b11, 41, 1, holes);
    a1.op.tag[1] = a1.op.tag[0];
    env.issue(a1);
    abort_in_tr(a1);
    env.dsink.p_ready = 100;
    env.wait_idle();
    check_aborted(a1);
    if (r1.n_jobs != r1.nsect || r1.n_drop != 0)
      env.err($sformatf("%s: %0d decode jobs (%0d dropped)", r1.str(), r1.n_jobs, r1.n_drop));
    // Round 2: every sector of a two-plane page discarded with the codec held.
    env.dsink.p_ready = 0;
    fill_page(0, 42, 0, 1);
    fill_page(0, 42, 1, 1);
    a2 = mk_read(0, 2'b11, 42, 1, smask_of(2'b11, 1'b0));
    a2.op.tag[1] = a2.op.tag[0];
    env.issue(a2);
    abort_in_tr(a2);
    env.dsink.p_ready = 100;
    env.wait_idle();
    check_aborted(a2);
    // The channel runs on.
    env.phy.die[0].t_r = 600;
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 43, 0, 2);
      env.issue(mk_read(d, 2'b01, 43, 2, smask_of(2'b01, 1'b1)));
      env.issue(mk_prog(d, 2'b10, 44, 2, smask_of(2'b10, 1'b0)));
    end
    env.wait_idle();
  endtask
endclass
