// tb_idn_codec: whole-codec bench around idn_codec. Clock, reset, the bench interface, the
// design, the cycle counter and watchdog, handshake assertions on every codec output, and
// the test chosen by +test=<vectors|random|tswitch|abort|reset|reset_offer|latency|tput|
// unc_roots|ooo|switch>.
// Plusargs: +name=<test name> +seed=<n> +max_cycles=<n> (watchdog) and the tests' own.
// Prints IDN-TEST PASS <name>, or IDN-TEST FAIL <name>: <reason> and stops with $fatal.
module tb_idn_codec;
  import idn_pkg::*;
  import idn_codec_tb_types_pkg::*;
  import idn_codec_tb_pkg::*;

  logic clk;
  string name;
  string test_name;
  int unsigned seed;
  longint max_cycles;

  idn_codec_if vif (.clk(clk));

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  idn_codec #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .syn_job_t(syn_job_t),
      .loc_job_t(loc_job_t),
      .err_blk_t(err_blk_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (vif.rst_n),
      .dec_job_i       (vif.dec_job),
      .dec_job_valid_i (vif.dec_job_valid),
      .dec_job_ready_o (vif.dec_job_ready),
      .enc_job_i       (vif.enc_job),
      .enc_job_valid_i (vif.enc_job_valid),
      .enc_job_ready_o (vif.enc_job_ready),
      .buf_req_o       (vif.buf_req),
      .buf_req_valid_o (vif.buf_req_valid),
      .buf_req_ready_i (vif.buf_req_ready),
      .buf_rsp_i       (vif.buf_rsp),
      .buf_rsp_valid_i (vif.buf_rsp_valid),
      .sec_res_o       (vif.sec_res),
      .sec_res_valid_o (vif.sec_res_valid),
      .sec_res_ready_i (vif.sec_res_ready),
      .enc_done_o      (vif.enc_done),
      .enc_done_valid_o(vif.enc_done_valid),
      .enc_done_ready_i(vif.enc_done_ready),
      .ctl_i           (vif.ctl),
      .abort_valid_i   (vif.abort_valid),
      .abort_tag_i     (vif.abort_tag)
  );

  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  // Lane probe: decode job taken into a lane's job queue, first and last unit taken.
  for (genvar l = 0; l < NL; l++) begin : g_lane_probe
    always @(posedge clk) begin
      if (vif.rst_n)
        idn_codec_lane_probe::event_at(
            l, u_dut.g_lane[l].u_lane.jq_push && !u_dut.g_lane[l].u_lane.job_i.enc,
            u_dut.g_lane[l].u_lane.dec_take && u_dut.g_lane[l].u_lane.unit_first,
            u_dut.g_lane[l].u_lane.dec_take && u_dut.g_lane[l].u_lane.unit_last, vif.cycle);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (vif.cycle > max_cycles) begin
      $display("IDN-TEST FAIL %s: watchdog, %0d cycles", name, vif.cycle);
      $fatal(1);
    end
  end

  // Valid/ready rule on every codec output: valid stays up and the payload stable until
  // ready; no unknown valid out of reset.
  for (genvar p = 0; p < NPORT; p++) begin : g_buf_sva
    a_buf_req_hold :
    assert property (@(posedge clk) disable iff (!vif.rst_n)
                     vif.buf_req_valid[p] && !vif.buf_req_ready[p]
                     |=> vif.buf_req_valid[p] && $stable(
        vif.buf_req[p]
    ))
    else $error("buffer port %0d request dropped or changed before ready", p);
    a_buf_req_known :
    assert property (@(posedge clk) disable iff (!vif.rst_n) !$isunknown(vif.buf_req_valid[p]))
    else $error("buffer port %0d valid unknown", p);
  end
  for (genvar c = 0; c < NCH; c++) begin : g_job_sva
    a_dec_ready_known :
    assert property (@(posedge clk) disable iff (!vif.rst_n) !$isunknown(vif.dec_job_ready[c]))
    else $error("decode job ready %0d unknown", c);
  end
  a_res_hold :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.sec_res_valid && !vif.sec_res_ready
                   |=> vif.sec_res_valid && $stable(
      vif.sec_res
  ))
  else $error("sector result dropped or changed before ready");
  a_enc_hold :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.enc_done_valid && !vif.enc_done_ready
                   |=> vif.enc_done_valid && $stable(
      vif.enc_done
  ))
  else $error("encode done dropped or changed before ready");
  a_res_known :
  assert property (@(posedge clk) disable iff (!vif.rst_n) !$isunknown(
      {vif.sec_res_valid, vif.enc_done_valid, vif.enc_job_ready}
  ))
  else $error("result valid or encode ready unknown");
  a_res_payload_known :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.sec_res_valid |-> !$isunknown(
      vif.sec_res
  ))
  else $error("sector result payload unknown");

  initial begin
    idn_codec_env  env;
    idn_codec_test test;
    int unsigned   errs;
    if (!$value$plusargs("name=%s", name)) name = "codec";
    if (!$value$plusargs("test=%s", test_name)) test_name = "vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));
    vif.cycle = 0;
    vif.rst_n = 1'b0;
    env = new(vif);
    env.sb.name = name;
    case (test_name)
      "vectors": begin
        idn_codec_test_vectors t;
        t = new(env, name);
        test = t;
      end
      "random": begin
        idn_codec_test_random t;
        t = new(env, name);
        test = t;
      end
      "tswitch": begin
        idn_codec_test_tswitch t;
        t = new(env, name);
        test = t;
      end
      "abort": begin
        idn_codec_test_abort t;
        t = new(env, name);
        test = t;
      end
      "reset": begin
        idn_codec_test_reset t;
        t = new(env, name);
        test = t;
      end
      "reset_offer": begin
        idn_codec_test_reset_offer t;
        t = new(env, name);
        test = t;
      end
      "latency": begin
        idn_codec_test_latency t;
        t = new(env, name);
        test = t;
      end
      "tput": begin
        idn_codec_test_tput t;
        t = new(env, name);
        test = t;
      end
      "unc_roots": begin
        idn_codec_test_unc_roots t;
        t = new(env, name);
        test = t;
      end
      "ooo": begin
        idn_codec_test_ooo t;
        t = new(env, name);
        test = t;
      end
      "switch": begin
        idn_codec_test_switch t;
        t = new(env, name);
        test = t;
      end
      default: begin
        $display("IDN-TEST FAIL %s: unknown test %s", name, test_name);
        $fatal(1);
      end
    endcase
    fork
      test.run();
      begin
        repeat (8) @(negedge clk);
        vif.rst_n <= 1'b1;
      end
    join
    errs = env.sb.errors + env.bufm.errors;
    $display("%s: %0d encode jobs, results %p, %0d dropped by abort", name, env.sb.n_enc,
             env.sb.n_res, env.sb.n_dropped);
    if (errs != 0) begin
      $display("IDN-TEST FAIL %s: %0d errors, first %s", name, errs,
               env.sb.first_err != "" ? env.sb.first_err : env.bufm.first_err);
      $fatal(1);
    end
    if (test.target_fail) begin
      $display("IDN-TEST FAIL %s: %s", name, test.fail_msg);
      $fatal(1);
    end
    $display("IDN-TEST PASS %s", name);
    $finish;
  end
endmodule
