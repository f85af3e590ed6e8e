// tb_idn_chan: testbench of one channel (idn_chan, CH = 0) with DIES_PER_CH die models
// behind the PHY model, a buffer-port model, a next-slot lookup model, a free sink and a
// decode-job sink. +name=<name> is the name printed, +test=<test> chooses the test (default:
// the name), +seed=N seeds $urandom, +cycles=N sets the cycle watchdog. A test passes when
// its body ends with no error from any model or check before the cycle watchdog; it prints
// IDN-TEST PASS or IDN-TEST FAIL with the reason.
`include "idn_typedefs.svh"

module tb_idn_chan;
  import idn_pkg::*;
  import idn_nand_pkg::*;
  import idn_chan_tb_pkg::*;

  localparam int unsigned RST_CYCLES = 10;

  logic clk;
  logic rst_init_n;
  logic rst_n;
  string tname;
  string tsel;
  int unsigned seed;
  longint limit;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PERIOD) clk = ~clk;
  end

  idn_phy_if phy_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  idn_chan_if chan_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rst_n = rst_init_n & ~chan_if.tb_rst_req;

  idn_chan #(
      .CFG      (CFG),
      .CH       (0),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .phy_req_t(phy_req_t),
      .phy_rsp_t(phy_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      // operations and events
      .op_i           (chan_if.op),
      .op_valid_i     (chan_if.op_valid),
      .op_ready_o     (chan_if.op_ready),
      .op_ev_o        (chan_if.op_ev),
      .op_ev_valid_o  (chan_if.op_ev_valid),
      // NAND PHY
      .phy_req_o      (phy_if.req),
      .phy_rsp_i      (phy_if.rsp),
      // buffer client port
      .buf_req_o      (chan_if.buf_req),
      .buf_req_valid_o(chan_if.buf_req_valid),
      .buf_req_ready_i(chan_if.buf_req_ready),
      .buf_rsp_i      (chan_if.buf_rsp),
      .buf_rsp_valid_i(chan_if.buf_rsp_valid),
      // next-slot lookup
      .nxt_slot_o     (chan_if.nxt_slot),
      .nxt_valid_o    (chan_if.nxt_slot_valid),
      .nxt_ready_i    (chan_if.nxt_slot_ready),
      .nxt_rsp_i      (chan_if.nxt_rsp),
      .nxt_rsp_valid_i(chan_if.nxt_rsp_valid),
      // program slot frees
      .free_o         (chan_if.free),
      .free_valid_o   (chan_if.free_valid),
      .free_ready_i   (chan_if.free_ready),
      // decode jobs
      .dec_job_o      (chan_if.dec_job),
      .dec_job_valid_o(chan_if.dec_job_valid),
      .dec_job_ready_i(chan_if.dec_job_ready),
      // control
      .ctl_i          (chan_if.ctl),
      .abort_valid_i  (chan_if.abort_valid),
      .abort_tag_i    (chan_if.abort_tag),
      .dq_busy_o      (chan_if.dq_busy)
  );

  idn_nand_phy  phy;
  idn_chan_env  env;
  idn_chan_test test;

  function automatic idn_chan_test make_test(string n);
    idn_chan_test_random tr;
    case (n)
      "chan_read": begin
        idn_chan_test_read t = new(env);
        return t;
      end
      "chan_read_2plane": begin
        idn_chan_test_read_2plane t = new(env);
        return t;
      end
      "chan_prog": begin
        idn_chan_test_prog t = new(env);
        return t;
      end
      "chan_prog_2plane": begin
        idn_chan_test_prog_2plane t = new(env);
        return t;
      end
      "chan_prog_mask": begin
        idn_chan_test_prog_mask t = new(env);
        return t;
      end
      "chan_erase": begin
        idn_chan_test_erase t = new(env);
        return t;
      end
      "chan_reset": begin
        idn_chan_test_reset t = new(env);
        return t;
      end
      "chan_read_id": begin
        idn_chan_test_read_id t = new(env);
        return t;
      end
      "chan_features": begin
        idn_chan_test_features t = new(env);
        return t;
      end
      "chan_status": begin
        idn_chan_test_status t = new(env);
        return t;
      end
      "chan_status_fail": begin
        idn_chan_test_status_fail t = new(env);
        return t;
      end
      "chan_timeout": begin
        idn_chan_test_timeout t = new(env);
        return t;
      end
      "chan_sector_mask": begin
        idn_chan_test_sector_mask t = new(env);
        return t;
      end
      "chan_scrambler": begin
        idn_chan_test_scrambler t = new(env);
        return t;
      end
      "chan_credits": begin
        idn_chan_test_credits t = new(env);
        return t;
      end
      "chan_abort": begin
        idn_chan_test_abort t = new(env);
        return t;
      end
      "chan_raw": begin
        idn_chan_test_raw t = new(env);
        return t;
      end
      "chan_read_retry": begin
        idn_chan_test_read_retry t = new(env);
        return t;
      end
      "chan_cache": begin
        idn_chan_test_cache t = new(env);
        return t;
      end
      "chan_suspend": begin
        idn_chan_test_suspend t = new(env);
        return t;
      end
      "chan_dq_busy": begin
        idn_chan_test_dq_busy t = new(env);
        return t;
      end
      "chan_timing_max": begin
        idn_chan_test_timing_max t = new(env);
        return t;
      end
      "chan_prog_holes": begin
        idn_chan_test_prog_holes t = new(env);
        return t;
      end
      "chan_cache_prog_pipe": begin
        idn_chan_test_cache_prog_pipe t = new(env);
        return t;
      end
      "chan_cache_read_pipe": begin
        idn_chan_test_cache_read_pipe t = new(env);
        return t;
      end
      "chan_cache_fail": begin
        idn_chan_test_cache_fail t = new(env);
        return t;
      end
      "chan_bus_insert": begin
        idn_chan_test_bus_insert t = new(env);
        return t;
      end
      "chan_bus_abort": begin
        idn_chan_test_bus_abort t = new(env);
        return t;
      end
      "chan_bus_reset": begin
        idn_chan_test_bus_reset t = new(env);
        return t;
      end
      "chan_bus_poll": begin
        idn_chan_test_bus_poll t = new(env);
        return t;
      end
      "chan_bus_poll_rand": begin
        idn_chan_test_bus_poll_rand t = new(env);
        return t;
      end
      "chan_prog_free": begin
        idn_chan_test_prog_free t = new(env);
        return t;
      end
      "chan_reset_prog": begin
        idn_chan_test_reset_prog t = new(env);
        return t;
      end
      "chan_reset_pend": begin
        idn_chan_test_reset_pend t = new(env);
        return t;
      end
      "chan_reset_confirm": begin
        idn_chan_test_reset_confirm t = new(env);
        return t;
      end
      "chan_dec_room": begin
        idn_chan_test_dec_room t = new(env);
        return t;
      end
      "chan_tmo_plane": begin
        idn_chan_test_tmo_plane t = new(env);
        return t;
      end
      "chan_susp_gate": begin
        idn_chan_test_susp_gate t = new(env);
        return t;
      end
      "chan_susp_drop": begin
        idn_chan_test_susp_drop t = new(env);
        return t;
      end
      "chan_susp_poll": begin
        idn_chan_test_susp_poll t = new(env);
        return t;
      end
      "chan_reset_traffic": begin
        idn_chan_test_reset_traffic t = new(env);
        return t;
      end
      default: begin
        // chan_random, chan_random_<seed>: random traffic
        if (n.substr(0, 10) == "chan_random") begin
          tr = new(env);
          return tr;
        end
        return null;
      end
    endcase
  endfunction

  task automatic finish(bit ok, string why);
    if (ok) $display("IDN-TEST PASS %s", tname);
    else begin
      $display("IDN-TEST FAIL %s %s", tname, why);
      $fatal(1, "test failed");
    end
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("name=%s", tname)) tname = "chan_read";
    if (!$value$plusargs("test=%s", tsel)) tsel = tname;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", limit)) limit = 3000000;
    void'($urandom(seed));
    rst_init_n = 1'b0;
    chan_if.tb_rst_req = 1'b0;
    phy = new("phy0", phy_if, PAGE_SIZE, 0);
    phy.lat = $urandom_range(IDN_PHY_LAT_MAX, 2);
    env = new(chan_if, phy);
    test = make_test(tsel);
    if (test == null) finish(1'b0, "unknown test name");
    test.fast_dies();
    test.apply();
    phy.run();
    env.run();
    repeat (RST_CYCLES) @(posedge clk);
    rst_init_n = 1'b1;
    repeat (20) @(posedge clk);
    fork
      test.body();
      begin
        repeat (limit) @(posedge clk);
        finish(1'b0, $sformatf("cycle watchdog (%0d cycles)", limit));
      end
    join_any
    repeat (100) @(posedge clk);
    phy.report();
    $display("IDN-TEST info %s: %0d operations, %0d retired, %0d cycles, PHY latency %0d", tname,
             env.n_ops, env.n_retired, env.cyc, phy.lat);
    if (idn_nand_log::count() != 0)
      finish(1'b0, $sformatf("%0d errors (first ones above)", idn_nand_log::count()));
    if (env.n_retired != env.n_ops)
      finish(1'b0, $sformatf("%0d of %0d operations retired", env.n_retired, env.n_ops));
    finish(1'b1, "");
  end
endmodule
