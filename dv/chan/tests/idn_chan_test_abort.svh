// chan_abort: abort by tag. A program aborted after its confirm command finishes and reports
// its real status (OP_DONE, page written). A two-plane read aborted (both tags) after two
// sectors of its data output is cut: fewer data-out bytes than the whole read, no byte lost
// outside dqs_gate, every decode job that still comes is right, every selected sector gets
// exactly one decode job (the cut and discarded ones dropped, so that their slots are freed),
// the read's own end events are accepted in any form; afterwards reads and programs on
// every die run clean.
class idn_chan_test_abort extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec p, r;
    longint t0;
    int unsigned rd = (ND > 1) ? 1 : 0;
    env.max_out = 2;
    // Program past its confirm.
    env.phy.die[0].t_prog = 6000;
    p = mk_prog(0, 2'b01, 95, 0, smask_of(2'b01, 1'b0));
    env.issue(p);
    t0 = env.cyc;
    while (!(env.phy.die[0].arr_busy && env.phy.die[0].arr_kind == idn_nand_die::A_PROG) &&
           env.cyc - t0 < 100000)
      @(negedge env.vif.clk);
    env.abort(p.op.tag[0]);
    // Read cut during its data output.
    fill_page(rd, 96, 0, 1);
    fill_page(rd, 96, 1, 1);
    r = mk_read(rd, 2'b11, 96, 1, smask_of(2'b11, 1'b0));
    env.issue(r);
    t0 = env.cyc;
    env.phy.die[rd].n_dout_data = 0;
    while (env.phy.die[rd].n_dout_data < 2 * idn_area_bytes(
        CFG, r.op.t
    ) && env.cyc - t0 < 100000)
      @(negedge env.vif.clk);
    env.abort(r.op.tag[0]);
    @(negedge env.vif.clk);
    env.abort(r.op.tag[1]);
    repeat (20000) @(negedge env.vif.clk);
    if (env.phy.die[rd].n_dout_data >= r.nsect * idn_area_bytes(CFG, r.op.t))
      env.err($sformatf(
              "aborted read not cut: %0d data-out bytes, %0d for the whole read",
              env.phy.die[rd].n_dout_data,
              r.nsect * idn_area_bytes(
                  CFG, r.op.t
              )
              ));
    if (!r.done) env.give_up(r);
    env.wait_idle();
    // Every selected sector of the aborted read gets exactly one decode job (a second one
    // fails in the environment): decoded, or dropped for the sectors cut or discarded.
    if (r.n_jobs != r.nsect || r.n_drop == 0)
      env.err(
          $sformatf(
          "aborted read: %0d decode jobs (%0d dropped) for %0d sectors", r.n_jobs, r.n_drop, r.nsect
          ));
    if (!p.done || p.n_od != 1) env.err("aborted program did not report its status");
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 97, 0, 2);
      env.issue(mk_read(d, 2'b01, 97, 2, smask_of(2'b01, 1'b1)));
      env.issue(mk_prog(d, 2'b10, 98, 2, smask_of(2'b10, 1'b0)));
    end
    env.wait_idle();
  endtask
endclass
