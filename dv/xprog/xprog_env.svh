// xprog_env: the models around the cluster.
// Function: builds the AXI read client, the buffer manager's ports, the codec, the front end,
//   the scheduler's and recovery engine's ports, the XOR engine and the read-out unit;
//   starts them with the scoreboard; sets the back-pressure of every ready and the gaps of
//   every input.
class xprog_env;
  virtual idn_xprog_if vif;
  xprog_sb             sb;
  xprog_axi_rd         rd;
  xprog_buf_model      bm;
  xprog_codec_model    codec;
  xprog_fe_model       fe;
  xprog_sched_model    sch;
  xprog_eng_model      eng;
  xprog_rdo_model      rdo;

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
    rd       = new(vif, sb);
    bm       = new(vif, sb);
    codec    = new(vif, sb);
    fe       = new(vif, sb);
    sch      = new(vif, sb);
    eng      = new(vif, sb);
    rdo      = new(vif, sb);
  endfunction

  // Same back-pressure percentage on every ready into the cluster and the same gap
  // percentage on every input stream.
  function void set_bp(int unsigned bp, int unsigned gap);
    rd.req_bp     = bp;
    rd.dat_bp     = gap;
    bm.wr_bp      = bp;
    bm.nxt_bp     = bp;
    bm.free_bp    = bp;
    codec.bp      = bp;
    codec.done_bp = gap;
    fe.bp         = bp;
    sch.gap_pct   = gap;
    sch.ev_bp     = bp;
    eng.s0_bp     = bp;
    eng.rd_bp     = bp;
    eng.ro_gap    = gap;
    rdo.bp        = bp;
  endfunction

  function void idle_inputs();
    vif.abort_valid      = 1'b0;
    vif.abort_tag        = '0;
    vif.cmd_valid        = 1'b0;
    vif.cmd_tag          = '0;
    vif.prog_fetch_valid = 1'b0;
    vif.deliver_valid    = 1'b0;
    vif.deliver          = '0;
    vif.rd_dat_valid     = 1'b0;
    vif.rd_req_ready     = 1'b0;
    vif.bufw_req_ready   = 1'b0;
    vif.nxt_ready        = 1'b0;
    vif.nxt_rsp_valid    = 1'b0;
    vif.free_ready       = 1'b0;
    vif.sgl_ready        = 1'b0;
    vif.sgl_rsp_valid    = 1'b0;
    vif.enc_job_ready    = 1'b0;
    vif.enc_done_valid   = 1'b0;
    vif.dma_ev_ready     = 1'b0;
    vif.xsw0_ready       = 1'b0;
    vif.rs_valid[0]      = 1'b0;
    vif.rs_ctx[0]        = '0;
    vif.fe_ready         = 1'b0;
    vif.ro_valid         = 1'b0;
    vif.ro               = '0;
    vif.ro_data          = '0;
    vif.ro_ready_r[0]    = 1'b0;
  endfunction

  task start();
    fork
      sb.run();
      rd.run();
      bm.run();
      codec.run();
      fe.run();
      sch.run();
      eng.run();
      rdo.run();
    join_none
  endtask
endclass
