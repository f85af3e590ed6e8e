// chan_cache: back-to-back reads and programs of a die marked as cache operations (the
// cache flag of every operation but the last of a chain), one sector each, with tR and tPROG
// of 4,000 cycles, so that the transfer of one page fits in the array time of the next. The
// array time must overlap the bus transfer: at least half of the data-out bytes of the
// flagged reads leave the die while its array reads the next page, and at least half of the
// data-in bytes of the programs after the first in a chain enter while the array programs
// the previous page.
// Data, jobs, events and frees are checked as in every read and program.
class idn_chan_test_cache extends idn_chan_test;
  localparam int unsigned CHAIN = 4;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    int unsigned a = idn_area_bytes(CFG, CFG.T_MAX);
    int unsigned rd_bytes, wr_bytes, ov_rd, ov_wr;
    fast_dies(4000, 4000, 3000);
    apply();
    env.max_out = 2;
    rd_bytes = 0;
    wr_bytes = 0;
    foreach (env.phy.die[d]) begin
      env.phy.die[d].n_dout_overlap = 0;
      env.phy.die[d].n_din_overlap  = 0;
    end
    for (int d = 0; d < ND; d++) begin
      for (int n = 0; n < CHAIN; n++) begin
        idn_chan_op_rec r;
        fill_page(d, 70, 0, n);
        r = mk_read(d, 2'b01, 70, n, idn_smask_t'(1) << $urandom_range(SPP - 1));
        r.op.cache = (n + 1 < CHAIN);
        if (r.op.cache) rd_bytes += r.nsect * a;
        env.issue(r);
      end
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      for (int n = 0; n < CHAIN; n++) begin
        idn_chan_op_rec r = mk_prog(d, 2'b10, 71, n, idn_smask_t'(1) << IDN_SPP_MAX);
        r.op.cache = (n + 1 < CHAIN);
        if (n != 0) wr_bytes += r.nsect * a;
        env.issue(r);
      end
    end
    env.wait_idle();
    ov_rd = 0;
    ov_wr = 0;
    foreach (env.phy.die[d]) begin
      ov_rd += env.phy.die[d].n_dout_overlap;
      ov_wr += env.phy.die[d].n_din_overlap;
    end
    $display("IDN-MEASURE chan_cache: read bytes overlapping tR %0d of %0d, program %0d of %0d",
             ov_rd, rd_bytes, ov_wr, wr_bytes);
    if (2 * ov_rd < rd_bytes) env.err("cache reads: data output does not overlap tR");
    if (2 * ov_wr < wr_bytes) env.err("cache programs: data input does not overlap tPROG");
  endtask
endclass
