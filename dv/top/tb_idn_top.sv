// tb_idn_top: top-level testbench of the block. Instantiates idn_top with the types of
// IDN_TYPEDEFS(CFG), clk_host at 2.0 ns and clk_core at 2.5 ns, the AXI and APB protocol
// checkers, one NAND PHY interface per channel, and runs the test named by +test= on the
// class-based environment. Plusargs: +name=<test name> +test=<test class> +seed=<n>.
`include "idn_typedefs.svh"

module tb_idn_top;
  import idn_pkg::*;
  import idn_env_pkg::*;
  import idn_top_test_pkg::*;

  localparam idn_cfg_t TB_CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(TB_CFG)

  logic clk_host;
  logic clk_core;

  initial begin
    clk_host = 0;
    forever #(HOST_HALF) clk_host = ~clk_host;
  end

  initial begin
    clk_core = 0;
    #(CORE_HALF / 3);
    forever #(CORE_HALF) clk_core = ~clk_core;
  end

  idn_env_if env_if (
      .clk_host(clk_host),
      .clk_core(clk_core)
  );
  idn_axi_if axi_if (
      .clk  (clk_host),
      .rst_n(env_if.rst_host_n)
  );
  idn_apb_if apb_if (
      .clk  (clk_host),
      .rst_n(env_if.rst_host_n)
  );
  idn_phy_if phy_if[TB_CFG.NUM_CH] (
      .clk  (clk_core),
      .rst_n(env_if.rst_core_n)
  );

  axi_req_t                     m_axi_req;
  axi_rsp_t                     m_axi_rsp;
  phy_req_t [TB_CFG.NUM_CH-1:0] phy_req;
  phy_rsp_t [TB_CFG.NUM_CH-1:0] phy_rsp;
  logic                         irq_cpl;
  logic                         irq_err;

  idn_top #(
      .CFG       (TB_CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .phy_req_t (phy_req_t),
      .phy_rsp_t (phy_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t),
      .syn_job_t (syn_job_t),
      .loc_job_t (loc_job_t),
      .err_blk_t (err_blk_t)
  ) dut (
      .clk_host_i (clk_host),
      .rst_host_ni(env_if.rst_host_n),
      .clk_core_i (clk_core),
      .rst_core_ni(env_if.rst_core_n),
      .m_axi_req_o(m_axi_req),
      .m_axi_rsp_i(m_axi_rsp),
      .apb_req_i  (apb_if.req),
      .apb_rsp_o  (apb_if.rsp),
      .phy_req_o  (phy_req),
      .phy_rsp_i  (phy_rsp),
      .irq_cpl_o  (irq_cpl),
      .irq_err_o  (irq_err)
  );

  assign axi_if.req = m_axi_req;
  assign m_axi_rsp = axi_if.rsp;
  assign env_if.irq_cpl = irq_cpl;
  assign env_if.irq_err = irq_err;

  for (genvar c = 0; c < TB_CFG.NUM_CH; c++) begin : g_phy
    assign phy_if[c].req = phy_req[c];
    assign phy_rsp[c] = phy_if[c].rsp;
  end

  idn_axi_checker u_axi_chk (
      .clk  (clk_host),
      .rst_n(env_if.rst_host_n),
      .req  (m_axi_req),
      .rsp  (m_axi_rsp)
  );

  idn_apb_checker u_apb_chk (
      .clk  (clk_host),
      .rst_n(env_if.rst_host_n),
      .req  (apb_if.req),
      .rsp  (apb_if.rsp)
  );

`ifndef IDN_TB_NO_PROBE
  // Codec latency probe on the decode-job and sector-result boundary inside the top.
  always @(posedge clk_core) begin
    for (int c = 0; c < TB_CFG.NUM_CH; c++)
    if (dut.dec_job_valid[c] && dut.dec_job_ready[c])
      idn_codec_probe::job(int'(dut.dec_job[c].slot), env_if.ccyc, $sformatf(
                           "ch %0d tag %0d sect %0d slot %0d",
                           c,
                           dut.dec_job[c].tag,
                           dut.dec_job[c].sect,
                           dut.dec_job[c].slot
                           ));
    if (dut.sec_res_valid && dut.sec_res_ready)
      idn_codec_probe::res(int'(dut.sec_res.slot), env_if.ccyc);
  end

  // Commands accepted by the scheduler, decode and encode jobs, sector results, operations
  // offered to and taken by the channels and the channel events, for the checks of the tests
  // (idn_unit_probe). An operation is offered in the first cycle of its valid (what 3).
  logic [TB_CFG.NUM_CH-1:0] op_held;
  always @(posedge clk_core) begin
    if (!env_if.rst_core_n) op_held <= '0;
    else for (int c = 0; c < TB_CFG.NUM_CH; c++) op_held[c] <= dut.op_valid[c] && !dut.op_ready[c];
  end
  always @(posedge clk_core) begin
    if (env_if.rst_core_n) begin
      for (int c = 0; c < TB_CFG.NUM_CH; c++)
      if (dut.op_valid[c] && !op_held[c])
        idn_unit_probe::put_chev(c, 3, int'(dut.op[c].kind), int'(dut.op[c].ldie),
                                 int'(dut.op[c].tag[0]), int'(dut.op[c].tag[1]), env_if.ccyc,
                                 dut.op[c].cache);
      if (dut.sec_res_valid && dut.sec_res_ready)
        idn_unit_probe::put_sres(int'(dut.sec_res.tag), int'(dut.sec_res.sect), dut.sec_res.res,
                                 int'(dut.sec_res.cbits), env_if.ccyc);
      if (dut.enc_job_valid && dut.enc_job_ready)
        idn_unit_probe::put_ejob(int'(dut.enc_job.tag), int'(dut.enc_job.sect), int'(dut.enc_job.t),
                                 32'(dut.enc_job.atag), int'(dut.enc_job.slot), env_if.ccyc);
      if (dut.cmd_valid)
        idn_unit_probe::put_chev(0, 2, int'(dut.cmd.kind), int'(dut.cmd.die), int'(dut.cmd.tag), 0,
                                 env_if.ccyc);
      for (int c = 0; c < TB_CFG.NUM_CH; c++) begin
        if (dut.dec_job_valid[c] && dut.dec_job_ready[c])
          idn_unit_probe::put_djob(int'(dut.dec_job[c].tag), int'(dut.dec_job[c].sect), env_if.ccyc,
                                   int'(dut.dec_job[c].t), int'(dut.dec_job[c].slot));
        if (dut.op_valid[c] && dut.op_ready[c])
          idn_unit_probe::put_chev(c, 0, int'(dut.op[c].kind), int'(dut.op[c].ldie),
                                   int'(dut.op[c].tag[0]), int'(dut.op[c].tag[1]), env_if.ccyc,
                                   dut.op[c].cache);
        if (dut.op_ev_valid[c])
          idn_unit_probe::put_chev(c, 1, int'(dut.op_ev[c].ev), int'(dut.op_ev[c].ldie),
                                   int'(dut.op_ev[c].tag[0]), int'(dut.op_ev[c].tag[1]),
                                   env_if.ccyc);
      end
    end
  end

  // Back half of the codec: sectors taken and released by each key equation solver (its
  // input and output handshakes) and each Chien engine (locator taken, end-of-sector report
  // taken), with their t and slot, then the per-cycle count of distinct t in flight.
  always @(posedge clk_core) begin
    if (!env_if.rst_core_n) idn_unit_probe::breset();
    else begin
      for (int k = 0; k < TB_CFG.NUM_SOLVERS; k++) begin
        if (dut.u_codec.u_pool.res_valid[k] && dut.u_codec.u_pool.res_ready[k])
          idn_unit_probe::bjob_release(0, int'(dut.u_codec.u_pool.res[k].ctx.job.slot),
                                       env_if.ccyc);
        if (dut.u_codec.u_pool.syn_valid_i && dut.u_codec.u_pool.disp[k] &&
            dut.u_codec.u_pool.idle[k])
          idn_unit_probe::bjob_take(0, k, int'(dut.u_codec.u_pool.syn_i.ctx.job.tag),
                                    int'(dut.u_codec.u_pool.syn_i.ctx.job.sect),
                                    int'(dut.u_codec.u_pool.syn_i.ctx.job.slot),
                                    int'(dut.u_codec.u_pool.syn_i.ctx.job.t), env_if.ccyc);
      end
      for (int l = 0; l < TB_CFG.NUM_LANES; l++) begin
        if (dut.u_codec.cdone_valid[l] && dut.u_codec.cdone_ready[l])
          idn_unit_probe::bjob_release(1, int'(dut.u_codec.cdone[l].ctx.job.slot), env_if.ccyc);
        if (dut.u_codec.chien_valid[l] && dut.u_codec.chien_ready[l])
          idn_unit_probe::bjob_take(
              1, l, int'(dut.u_codec.loc.ctx.job.tag), int'(dut.u_codec.loc.ctx.job.sect),
              int'(dut.u_codec.loc.ctx.job.slot), int'(dut.u_codec.loc.ctx.job.t), env_if.ccyc);
      end
      idn_unit_probe::bcycle(env_if.ccyc);
    end
  end

  // Codec lanes inside the top: decode units streamed and the cycles a lane has work (a decode
  // job in its queue or a decode unit in its unit stage) once its stream has started
  // (idn_unit_probe::lane_cycle). A lane that ran out of jobs starts
  // counting again with its next first unit, so the fixed latency from a job's arrival at an
  // idle lane to its first unit is not counted; every later stall (bank grants, read-ahead,
  // gaps between queued jobs) is.
  for (genvar l = 0; l < TB_CFG.NUM_LANES; l++) begin : g_lane_probe
    always @(posedge clk_core) begin
      if (env_if.rst_core_n)
        idn_unit_probe::lane_cycle(l,
                                   (dut.u_codec.g_lane[l].u_lane.use_job_valid &&
                                       !dut.u_codec.g_lane[l].u_lane.use_job.enc) ||
                                   (dut.u_codec.g_lane[l].u_lane.unit_valid &&
                                    !dut.u_codec.g_lane[l].u_lane.ujob_q.enc),
                                   dut.u_codec.g_lane[l].u_lane.dec_take);
    end
  end

  // Free slots of the sector buffer (no register shows them).
  assign env_if.buf_free = 16'(dut.buf_free_count);

  // +trace_top: every handshake on the command, operation, result and completion
  // boundaries inside the top (unit boundaries of the interface chapter), for diagnosis.
  bit trace_top;
  initial trace_top = $test$plusargs("trace_top");
  logic apb_psel_q, irq_cpl_q;
  always @(posedge clk_core) begin
    apb_psel_q <= apb_if.req.psel;
    irq_cpl_q  <= irq_cpl;
  end
  always @(posedge clk_core) begin
    if (trace_top && env_if.rst_core_n) begin
      if (dut.cmd_valid)
        $display(
            "TRACE %0d cmd tag %0d %s die %0d pl %b blk %0d pg %0d sm %h t %0d",
            env_if.ccyc,
            dut.cmd.tag,
            dut.cmd.kind.name(),
            dut.cmd.die,
            dut.cmd.plane_mask,
            dut.cmd.block,
            dut.cmd.page,
            dut.cmd.sect_mask,
            dut.cmd.t
        );
      for (int c = 0; c < TB_CFG.NUM_CH; c++) begin
        if (dut.op_valid[c] && dut.op_ready[c])
          $display(
              "TRACE %0d op ch%0d %s ldie %0d pl %b blk %0d pg %0d sm %h tags %0d/%0d %s",
              env_if.ccyc,
              c,
              dut.op[c].kind.name(),
              dut.op[c].ldie,
              dut.op[c].plane_mask,
              dut.op[c].block,
              dut.op[c].page,
              dut.op[c].sect_mask,
              dut.op[c].tag[0],
              dut.op[c].tag[1],
              dut.op[c].cache ? "cache" : ""
          );
        if (dut.op_ev_valid[c])
          $display(
              "TRACE %0d op_ev ch%0d %s %s ldie %0d tags %0d/%0d",
              env_if.ccyc,
              c,
              dut.op_ev[c].ev.name(),
              dut.op_ev[c].kind.name(),
              dut.op_ev[c].ldie,
              dut.op_ev[c].tag[0],
              dut.op_ev[c].tag[1]
          );
      end
      if (dut.rec_ev_valid && dut.rec_ev_ready)
        $display(
            "TRACE %0d rec_ev %s %s tags %0d/%0d",
            env_if.ccyc,
            dut.rec_ev.ev.name(),
            dut.rec_ev.kind.name(),
            dut.rec_ev.tag[0],
            dut.rec_ev.tag[1]
        );
      if (env_if.ccyc % 1000 == 0)
        $display(
            "TRACE %0d buf free %0d prog_room %0d",
            env_if.ccyc,
            dut.buf_free_count,
            dut.buf_prog_room
        );
      if (env_if.ccyc % 5000 == 0) begin
        if (dut.res_req_valid && !dut.res_req_ready)
          $display(
              "TRACE %0d res_req pending prog %0d count %0d (free %0d)",
              env_if.ccyc,
              dut.res_req.prog,
              dut.res_req.count,
              dut.buf_free_count
          );
        for (int c = 0; c < TB_CFG.NUM_CH; c++)
        if (dut.op_valid[c] && !dut.op_ready[c])
          $display(
              "TRACE %0d op ch%0d pending %s tag %0d",
              env_if.ccyc,
              c,
              dut.op[c].kind.name(),
              dut.op[c].tag[0]
          );
        if (dut.prog_fetch_valid && !dut.prog_fetch_ready)
          $display("TRACE %0d prog_fetch pending tag %0d", env_if.ccyc, dut.prog_fetch.tag);
        if (dut.res_rsp_valid && !dut.res_rsp_ready)
          $display("TRACE %0d res_rsp pending", env_if.ccyc);
      end
      if (dut.res_req_valid && dut.res_req_ready)
        $display(
            "TRACE %0d res_req prog %0d count %0d (free %0d)",
            env_if.ccyc,
            dut.res_req.prog,
            dut.res_req.count,
            dut.buf_free_count
        );
      if (dut.res_rsp_valid && dut.res_rsp_ready)
        $display(
            "TRACE %0d res_rsp head %0d die %0d prog %0d",
            env_if.ccyc,
            dut.res_rsp.head_slot,
            dut.u_sched.u_res.cur_die_q,
            dut.u_sched.u_res.cur_prog_q
        );
      for (int c = 0; c < TB_CFG.NUM_CH; c++)
      if (dut.dec_job_valid[c] && dut.dec_job_ready[c])
        $display(
            "TRACE %0d djob ch%0d tag %0d sect %0d slot %0d",
            env_if.ccyc,
            c,
            dut.dec_job[c].tag,
            dut.dec_job[c].sect,
            dut.dec_job[c].slot
        );
      if (dut.prog_fetch_valid && dut.prog_fetch_ready)
        $display(
            "TRACE %0d prog_fetch tag %0d head %0d sm %h",
            env_if.ccyc,
            dut.prog_fetch.tag,
            dut.prog_fetch.head_slot,
            dut.prog_fetch.sect_mask
        );
      if (dut.prog_ready_valid)
        $display(
            "TRACE %0d prog_ready tag %0d err %0d",
            env_if.ccyc,
            dut.prog_ready_tag,
            dut.prog_ready_err
        );
      if (dut.sec_res_valid && dut.sec_res_ready)
        $display(
            "TRACE %0d sec_res slot %0d tag %0d sect %0d %s cbits %0d",
            env_if.ccyc,
            dut.sec_res.slot,
            dut.sec_res.tag,
            dut.sec_res.sect,
            dut.sec_res.res.name(),
            dut.sec_res.cbits
        );
      if (dut.deliver_valid && dut.deliver_ready)
        $display(
            "TRACE %0d deliver slot %0d tag %0d sect %0d erased %0d",
            env_if.ccyc,
            dut.deliver.slot,
            dut.deliver.tag,
            dut.deliver.sect,
            dut.deliver.erased
        );
      if (dut.dma_ev_valid && dut.dma_ev_ready)
        $display(
            "TRACE %0d dma_ev %s tag %0d sect %0d",
            env_if.ccyc,
            dut.dma_ev.ev.name(),
            dut.dma_ev.tag,
            dut.dma_ev.sect
        );
      if (dut.retry_valid && dut.retry_ready)
        $display(
            "TRACE %0d retry tag %0d sm %h idx %0d done %0d",
            env_if.ccyc,
            dut.retry.tag,
            dut.retry.sect_mask,
            dut.retry.retry_idx,
            dut.retry.done
        );
      if (dut.cpl_req_valid && dut.cpl_req_ready)
        $display(
            "TRACE %0d cpl_req tag %0d %s result %h",
            env_if.ccyc,
            dut.cpl_req.tag,
            dut.cpl_req.status.name(),
            dut.cpl_req.result
        );
      for (int f = 0; f < TB_CFG.NUM_CH + 2; f++)
      if (dut.free_valid[f] && dut.free_ready[f])
        $display(
            "TRACE %0d free src%0d slot %0d prog %0d",
            env_if.ccyc,
            f,
            dut.free_req[f].slot,
            dut.free_req[f].prog
        );
      if (apb_if.req.psel && !apb_psel_q)
        $display(
            "TRACE %0d apb_start %s %h",
            env_if.ccyc,
            apb_if.req.pwrite ? "wr" : "rd",
            apb_if.req.paddr
        );
      if (irq_cpl && !irq_cpl_q) $display("TRACE %0d irq_cpl", env_if.ccyc);
      if (dut.err_ev_valid[0]) $display("TRACE %0d err_ev fe", env_if.ccyc);
      if (dut.err_ev_valid[1]) $display("TRACE %0d err_ev rec", env_if.ccyc);
    end
  end

  // +trace_top: bus jobs of every channel's sequencer (job kind, die) and their end.
  for (genvar c = 0; c < TB_CFG.NUM_CH; c++) begin : g_job_trace
    always @(posedge clk_core) begin
      if (trace_top && env_if.rst_core_n) begin
        if (dut.g_chan[c].u_chan.u_seq.job_valid && dut.g_chan[c].u_chan.u_seq.job_ready)
          $display(
              "TRACE %0d job ch%0d %s ldie %0d",
              env_if.ccyc,
              c,
              dut.g_chan[c].u_chan.u_seq.job.jk.name(),
              dut.g_chan[c].u_chan.u_seq.job.ldie
          );
        if (dut.g_chan[c].u_chan.u_seq.jres_valid)
          $display(
              "TRACE %0d jres ch%0d ldie %0d", env_if.ccyc, c, dut.g_chan[c].u_chan.u_seq.jres.ldie
          );
      end
    end
  end

  // Reset check: no unit boundary inside the top may present a valid while the core reset
  // is asserted (a unit not yet reset would reach the buffer RAMs or another unit).
  always @(posedge clk_core) begin
    if (!env_if.rst_core_n && env_if.ccyc > 1) begin
      if (dut.buf_req_valid != '0)
        idn_env_log::err("tb", $sformatf(
                         "buffer requests %b during the core reset", dut.buf_req_valid));
      if (dut.dec_job_valid != '0 || dut.enc_job_valid || dut.sec_res_valid ||
          dut.deliver_valid || dut.cmd_valid || dut.op_valid != '0)
        idn_env_log::err("tb", "a unit handshake is valid during the core reset");
    end
  end
`endif

  // Per-channel interface handles, set at time 0 from the generate scope.
  virtual idn_phy_if phy_vifs[TB_CFG.NUM_CH];
  for (genvar c = 0; c < TB_CFG.NUM_CH; c++) begin : g_vif
    initial phy_vifs[c] = phy_if[c];
  end

  // Resets start high so that the environment's first assertion (at 1 ps, before any clock
  // edge) is a falling edge: every asynchronously reset flop is reset before it is clocked.
  initial begin
    env_if.rst_host_n = 1;
    env_if.rst_core_n = 1;
  end

  idn_env env;
  idn_test_base test;

  initial begin
    string tname;
    string tclass;
    int unsigned seed;
    if (!$value$plusargs("name=%s", tname)) tname = "top_unnamed";
    if (!$value$plusargs("test=%s", tclass)) tclass = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1;
    env = new(tname, env_if, axi_if, apb_if);
    foreach (phy_vifs[c]) env.phy_vif[c] = phy_vifs[c];
    env.build();
    test = idn_top_test_pkg::create(tclass, env);
    if (test == null) begin
      $display("IDN-TEST FAIL %s unknown test class %s", tname, tclass);
      $fatal(1, "unknown test");
    end
    test.seed = seed;
    test.run();
  end
endmodule
