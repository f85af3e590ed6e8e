// chan_bus_abort: aborts while a data output is paused for another die's read start. Die 0
// reads a two-plane page; once its data output has begun, die 1 gets a one-plane read,
// whose start is inserted at the next sector boundary. While CE# of die 1 is low (die 0's
// output paused, die 1's confirm not yet issued):
//   case 0: abort of die 0's plane 0 tag: the rest of plane 0 is discarded (dropped decode
//           jobs) and plane 1 resumes with 06h-E0h, every byte of it right;
//   case 1: abort of both of die 0's tags: no data-out of die 0 after the pause;
//   case 2: abort of die 1's tag: die 1's read is cut before its output (every decode job
//           dropped) and die 0's read completes right.
// Every selected sector gets exactly one decode job; die 1's read is right (cases 0, 1).
class idn_chan_test_bus_abort extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // Log position of die d's command c at or after cycle t, or -1.
  function int cmd_after(int d, logic [7:0] c, longint t);
    foreach (env.phy.blog[i])
    if (!env.phy.blog[i].dout && env.phy.blog[i].die == d && env.phy.blog[i].code == c &&
        env.phy.blog[i].cyc >= t)
      return i;
    return -1;
  endfunction

  task one(int unsigned v, int unsigned blk);
    idn_chan_op_rec ra, rb;
    longint t0, t_ab;
    int unsigned total;
    int ie;
    for (int p = 0; p < 2; p++) begin
      fill_page(0, blk, p, 2);
      fill_page(1, blk, p, 2);
    end
    env.phy.blog.delete();
    ra = mk_read(0, 2'b11, blk, 2, smask_of(2'b11, 1'b0));
    rb = mk_read(1, 2'b01, blk, 2, smask_of(2'b01, 1'b1));
    total = ra.nsect * idn_area_bytes(CFG, ra.op.t);
    env.issue(ra);
    env.phy.die[0].n_dout_data = 0;
    t0 = env.cyc;
    while (env.phy.die[0].n_dout_data == 0 && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    env.issue(rb);
    t0 = env.cyc;
    while (!env.phy.ce_low[1] && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    if (!env.phy.ce_low[1]) begin
      env.err($sformatf("case %0d: die 1 never selected during die 0's output", v));
      return;
    end
    t_ab = env.cyc;
    if (v == 2) begin
      env.abort(rb.op.tag[0]);
    end else begin
      env.abort(ra.op.tag[0]);
      if (v == 1) begin
        @(negedge env.vif.clk);
        env.abort(ra.op.tag[1]);
      end
    end
    t0 = env.cyc;
    while (!(ra.done && rb.done) && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    if (!ra.done) env.give_up(ra);
    if (!rb.done) env.give_up(rb);
    env.wait_idle();
    // The abort came while the output was paused: die 1's confirm followed it.
    if (cmd_after(1, ctl.opt[IDN_OPT_READ_2].code, t_ab) < 0)
      env.err($sformatf("case %0d: the abort did not come during the pause", v));
    if (ra.n_jobs != ra.nsect || rb.n_jobs != rb.nsect)
      env.err($sformatf(
              "case %0d: decode jobs %0d of %0d (die 0), %0d of %0d (die 1)",
              v,
              ra.n_jobs,
              ra.nsect,
              rb.n_jobs,
              rb.nsect
              ));
    case (v)
      0: begin
        if (ra.n_drop == 0 || ra.n_drop >= ra.nsect / 2)
          env.err($sformatf(
                  "case 0: %0d dropped jobs of die 0's read, %0d sectors per plane",
                  ra.n_drop,
                  ra.nsect / 2
                  ));
        if (insert_seen(0, 1, ctl.opt[IDN_OPT_CHG_COL_EN].code) < 0)
          env.err("case 0: plane 1 not resumed with 06h-E0h after the pause");
        if (rb.n_drop != 0) env.err("case 0: dropped jobs of die 1's read");
      end
      1: begin
        ie = cmd_after(1, ctl.opt[IDN_OPT_READ_2].code, t_ab);
        for (int i = ie + 1; i < env.phy.blog.size(); i++)
        if (ie >= 0 && env.phy.blog[i].die == 0 && env.phy.blog[i].dout)
          env.err("case 1: die 0 output data after its abort");
        if (env.phy.die[0].n_dout_data >= total || ra.n_drop == 0)
          env.err($sformatf(
                  "case 1: die 0 not cut: %0d of %0d bytes, %0d dropped jobs",
                  env.phy.die[0].n_dout_data,
                  total,
                  ra.n_drop
                  ));
        if (rb.n_drop != 0) env.err("case 1: dropped jobs of die 1's read");
      end
      default: begin
        if (rb.n_drop != rb.nsect)
          env.err($sformatf("case 2: %0d of %0d jobs of die 1's read dropped", rb.n_drop, rb.nsect
                  ));
        if (ra.n_drop != 0) env.err("case 2: dropped jobs of die 0's read");
      end
    endcase
  endtask

  virtual task body();
    if (ND < 2) begin
      env.err("two dies needed");
      return;
    end
    env.max_out = 2;
    env.phy.log_en = 1;
    for (int unsigned v = 0; v < 3; v++) one(v, 50 + v);
    env.phy.log_en = 0;
    // Clean traffic on every die afterwards.
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 60, 0, 3);
      env.issue(mk_read(d, 2'b01, 60, 3, smask_of(2'b01, 1'b1)));
    end
    env.wait_idle();
  endtask
endclass
