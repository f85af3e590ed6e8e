// chan_random: random traffic on fixed seeds: reads (one or two planes, random sector masks,
// back to previously programmed or filled pages), programs of fresh pages, erases, read ID,
// read status, set and get features, with random timings, random back-pressure and random
// latencies on every port. Every operation is checked as in the directed tests.
class idn_chan_test_random extends idn_chan_test;
  int unsigned n_ops = 40;
  int unsigned next_pg[ND];
  idn_chan_op_rec written[ND][$];

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    random_timings();
    random_backpressure(30);
    env.phy.lat = $urandom_range(IDN_PHY_LAT_MAX, 2);
    apply();
  endfunction

  function void one_op();
    int unsigned d = $urandom_range(ND - 1);
    int unsigned k = $urandom_range(99);
    logic [1:0] pm = 2'($urandom_range(3, 1));
    int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
    idn_chan_op_rec r;
    if (k < 40) begin
      if (written[d].size() != 0 && $urandom_range(1)) begin
        idn_chan_op_rec w = written[d][$urandom_range(written[d].size()-1)];
        r = mk_read(d, w.op.plane_mask, w.op.block, w.op.page, w.op.sect_mask, w.op.t);
      end else begin
        int unsigned pg = $urandom_range(255);
        fill_page(d, 100, 0, pg);
        fill_page(d, 100, 1, pg);
        r = mk_read(d, pm, 100, pg, smask_of(pm, 1'b1), t);
      end
    end else if (k < 65) begin
      r = mk_prog(d, pm, 110, next_pg[d]++, smask_of(pm, 1'b0), t);
      written[d].push_back(r);
    end else if (k < 72) begin
      fill_page(d, 120, 0, 1);
      r = mk(IDN_NOP_ERASE, d, pm, 120);
    end else if (k < 80) begin
      r = mk(IDN_NOP_READ_ID, d);
      r.chk_result = 1;
      r.exp_result = env.phy.die[d].id_word(0);
    end else if (k < 88) begin
      r = mk(IDN_NOP_READ_STATUS, d);
      r.chk_result = 1;
      r.exp_result = 32'h0000_00E0;
    end else if (k < 94) begin
      r = mk(IDN_NOP_SET_FEAT, d);
      r.op.feat_addr = 8'h10 + 8'(d);
      r.op.feat_data = $urandom;
    end else begin
      r = mk(IDN_NOP_GET_FEAT, d);
      r.op.feat_addr = 8'h90;
      r.chk_result = 1;
      r.exp_result = 32'h0;
    end
    env.issue(r);
  endfunction

  virtual task body();
    configure();
    for (int n = 0; n < n_ops; n++) one_op();
    env.wait_idle(4000000);
  endtask
endclass
