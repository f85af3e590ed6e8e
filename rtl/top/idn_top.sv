// idn_top: the Idaho-NFC NAND flash controller.
// Function: connects the host bridges (AXI4 master, APB4 slave), the register file, the
//   AXI master, the front end, the die scheduler, one channel (sequencer and PHY adapter)
//   per NAND channel, the buffer manager, the codec, the DMA and the recovery engine.
//   Resets are synchronized per domain; the interrupts are synchronized into clk_host.
// Latency: see the unit chapters of the specification.
// Handshakes: AXI4 and APB4 on the host ports, the NAND PHY interface per channel.
`include "idn_typedefs.svh"
module idn_top #(
    parameter idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter type               axi_req_t  = logic,
    parameter type               axi_rsp_t  = logic,
    parameter type               phy_req_t  = logic,
    parameter type               phy_rsp_t  = logic,
    parameter type               mem_req_t  = logic,
    parameter type               mem_rdat_t = logic,
    parameter type               mem_wdat_t = logic,
    parameter type               mem_wrsp_t = logic,
    parameter type               buf_req_t  = logic,
    parameter type               buf_rsp_t  = logic,
    parameter type               syn_job_t  = logic,
    parameter type               loc_job_t  = logic,
    parameter type               err_blk_t  = logic
) (
    // Clocks and resets (active low, asynchronous assert)
    input  logic                                   clk_host_i,
    input  logic                                   rst_host_ni,
    input  logic                                   clk_core_i,
    input  logic                                   rst_core_ni,
    // Host AXI4 master port (clk_host)
    output axi_req_t                               m_axi_req_o,
    input  axi_rsp_t                               m_axi_rsp_i,
    // APB4 register port (clk_host)
    input  idn_pkg::idn_apb_req_t                  apb_req_i,
    output idn_pkg::idn_apb_rsp_t                  apb_rsp_o,
    // NAND PHY interface per channel (clk_core)
    output phy_req_t              [CFG.NUM_CH-1:0] phy_req_o,
    input  phy_rsp_t              [CFG.NUM_CH-1:0] phy_rsp_i,
    // Interrupts (clk_host)
    output logic                                   irq_cpl_o,
    output logic                                   irq_err_o
);
  import idn_pkg::*;

  if (!idn_cfg_ok(CFG)) begin : g_cfg_check
    $error("idn_top: illegal configuration");
  end

  localparam int unsigned NUM_CH = CFG.NUM_CH;
  localparam int unsigned NUM_DIES = idn_num_dies(CFG);
  localparam int unsigned NUM_LANES = CFG.NUM_LANES;
  localparam int unsigned NUM_RINGS = CFG.NUM_SQ;
  localparam int unsigned N_RD = 2;  // AXI read clients
  localparam int unsigned N_WR = 3;  // AXI write clients
  localparam int unsigned RD_FETCH = 0;
  localparam int unsigned RD_DMA = 1;
  localparam int unsigned WR_CPL = 0;
  localparam int unsigned WR_DMA = 1;
  localparam int unsigned WR_XRO = 2;  // XOR read-out unit
  localparam int unsigned N_CLI = NUM_CH + NUM_LANES + 3;  // buffer clients
  localparam int unsigned CLI_LANE = NUM_CH;
  localparam int unsigned CLI_CORR = NUM_CH + NUM_LANES;
  localparam int unsigned CLI_DMA_R = CLI_CORR + 1;
  localparam int unsigned CLI_DMA_W = CLI_CORR + 2;
  localparam int unsigned N_NXT = NUM_CH + 1;  // next-slot lookups
  localparam int unsigned NXT_DMA = NUM_CH;
  localparam int unsigned N_FREE = NUM_CH + 2;  // slot frees
  localparam int unsigned FREE_DMA = NUM_CH;
  localparam int unsigned FREE_REC = NUM_CH + 1;
  localparam int unsigned ERR_FE = 0;
  localparam int unsigned ERR_REC = 1;

  // ---------------------------------------------------------------------------------------
  // Resets: asynchronous assert, synchronous release per domain
  // ---------------------------------------------------------------------------------------
  logic rst_host_n;
  logic rst_core_n;

  idn_rst_sync u_rst_host (
      .clk_i (clk_host_i),
      .rst_ni(rst_host_ni),
      .rst_no(rst_host_n)
  );

  idn_rst_sync u_rst_core (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_core_n)
  );

  // ---------------------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------------------
  // Register access
  idn_reg_req_t                    reg_req;
  logic                            reg_req_valid;
  logic                            reg_req_ready;
  idn_reg_rsp_t                    reg_rsp;
  logic                            reg_rsp_valid;
  idn_ctl_t                        ctl;
  logic                            fetch_en;
  idn_ring_regs_t  [NUM_RINGS-1:0] ring_regs;
  idn_ring_stat_t  [NUM_RINGS-1:0] ring_stat;
  logic                            abort_valid;
  idn_tag_t                        abort_tag;
  idn_err_ev_t     [          1:0] err_ev;
  logic            [          1:0] err_ev_valid;
  idn_cpl_ev_t                     cpl_ev;
  logic                            cpl_ev_valid;
  logic            [   NUM_CH-1:0] dq_busy;
  logic                            fe_busy;
  logic                            irq_cpl_core;
  logic                            irq_err_core;

  // AXI, core side
  axi_req_t                        core_axi_req;
  axi_rsp_t                        core_axi_rsp;

  // AXI master clients
  mem_req_t        [     N_RD-1:0] rd_req;
  logic            [     N_RD-1:0] rd_req_valid;
  logic            [     N_RD-1:0] rd_req_ready;
  mem_rdat_t       [     N_RD-1:0] rd_dat;
  logic            [     N_RD-1:0] rd_dat_valid;
  logic            [     N_RD-1:0] rd_dat_ready;
  mem_req_t        [     N_WR-1:0] wr_req;
  logic            [     N_WR-1:0] wr_req_valid;
  logic            [     N_WR-1:0] wr_req_ready;
  mem_wdat_t       [     N_WR-1:0] wr_dat;
  logic            [     N_WR-1:0] wr_dat_valid;
  logic            [     N_WR-1:0] wr_dat_ready;
  mem_wrsp_t       [     N_WR-1:0] wr_rsp;
  logic            [     N_WR-1:0] wr_rsp_valid;
  logic            [     N_WR-1:0] wr_rsp_ready;

  // Front end -> scheduler and recovery engine
  idn_cmd_t                        cmd;
  logic                            cmd_valid;
  logic            [ NUM_DIES-1:0] cmd_credit;

  // Scheduler <-> channels
  idn_op_t         [   NUM_CH-1:0] op;
  logic            [   NUM_CH-1:0] op_valid;
  logic            [   NUM_CH-1:0] op_ready;
  logic            [ NUM_DIES-1:0] seq_room;  // die d = channel * DIES_PER_CH + die in channel
  idn_op_ev_t      [   NUM_CH-1:0] op_ev;
  logic            [   NUM_CH-1:0] op_ev_valid;

  // Scheduler <-> recovery engine
  idn_op_ev_t                      rec_ev;
  logic                            rec_ev_valid;
  logic                            rec_ev_ready;
  idn_retry_req_t                  retry;
  logic                            retry_valid;
  logic                            retry_ready;
  idn_cb_done_t                    cb_done;
  logic                            cb_done_valid;
  logic                            cb_done_ready;

  // Scheduler <-> buffer manager, DMA
  idn_res_req_t                    res_req;
  logic                            res_req_valid;
  logic                            res_req_ready;
  idn_res_rsp_t                    res_rsp;
  logic                            res_rsp_valid;
  logic                            res_rsp_ready;
  idn_prog_fetch_t                 prog_fetch;
  logic                            prog_fetch_valid;
  logic                            prog_fetch_ready;
  idn_tag_t                        prog_ready_tag;
  logic                            prog_ready_valid;
  logic                            prog_ready_err;

  // Buffer clients
  buf_req_t        [    N_CLI-1:0] buf_req;
  logic            [    N_CLI-1:0] buf_req_valid;
  logic            [    N_CLI-1:0] buf_req_ready;
  buf_rsp_t        [    N_CLI-1:0] buf_rsp;
  logic            [    N_CLI-1:0] buf_rsp_valid;
  idn_slot_t       [    N_NXT-1:0] nxt_slot;
  logic            [    N_NXT-1:0] nxt_valid;
  logic            [    N_NXT-1:0] nxt_ready;
  idn_slot_t       [    N_NXT-1:0] nxt_rsp;
  logic            [    N_NXT-1:0] nxt_rsp_valid;
  idn_free_req_t   [   N_FREE-1:0] free_req;
  logic            [   N_FREE-1:0] free_valid;
  logic            [   N_FREE-1:0] free_ready;
  logic            [ IDN_SLOT_W:0] buf_free_count;
  logic            [ IDN_SLOT_W:0] buf_prog_room;
  idn_res_rel_t                    res_rel;
  logic                            res_rel_valid;
  logic                            res_rel_ready;

  // Channels -> codec, DMA <-> codec
  idn_dec_job_t    [   NUM_CH-1:0] dec_job;
  logic            [   NUM_CH-1:0] dec_job_valid;
  logic            [   NUM_CH-1:0] dec_job_ready;
  logic            [   NUM_CH-1:0] dec_land;  // a sector landed: its decode job taken
  idn_enc_job_t                    enc_job;
  logic                            enc_job_valid;
  logic                            enc_job_ready;
  idn_enc_done_t                   enc_done;
  logic                            enc_done_valid;
  logic                            enc_done_ready;

  // Codec -> recovery engine -> DMA
  idn_sec_res_t                    sec_res;
  logic                            sec_res_valid;
  logic                            sec_res_ready;
  idn_deliver_t                    deliver;
  logic                            deliver_valid;
  logic                            deliver_ready;
  idn_dma_ev_t                     dma_ev;
  logic                            dma_ev_valid;
  logic                            dma_ev_ready;

  // DMA <-> front end (scatter lists), recovery engine -> front end (completions)
  idn_tag_t                        sgl_tag;
  logic                            sgl_valid;
  logic                            sgl_ready;
  idn_sgl_t                        sgl;
  logic                            sgl_rsp_valid;
  idn_cpl_req_t                    cpl_req;
  logic                            cpl_req_valid;
  logic                            cpl_req_ready;

  // ---------------------------------------------------------------------------------------
  // Host bridges and register file
  // ---------------------------------------------------------------------------------------
  idn_apb_bridge #(
      .CFG(CFG)
  ) u_apb_bridge (
      .clk_host_i     (clk_host_i),
      .rst_host_ni    (rst_host_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .clk_core_i     (clk_core_i),
      .rst_core_ni    (rst_core_n),
      .reg_req_o      (reg_req),
      .reg_req_valid_o(reg_req_valid),
      .reg_req_ready_i(reg_req_ready),
      .reg_rsp_i      (reg_rsp),
      .reg_rsp_valid_i(reg_rsp_valid)
  );

  // XOR engine ports (the engine and its connections: XOR engine section below)
  localparam int unsigned NXCTX = idn_xor_ctxs(CFG);

  idn_xor_st_t     [     NXCTX-1:0]                 xor_st;
  logic                                             xor_cmd_ready;
  idn_xor_sw_t     [           1:0]                 xor_sw;
  logic            [           1:0][CFG.AXI_DW-1:0] xor_sw_data;
  logic            [           1:0]                 xor_sw_valid;
  logic            [           1:0]                 xor_sw_ready;
  idn_xor_poison_t                                  xor_poison;
  logic                                             xor_poison_valid;
  logic                                             xor_poison_ev;
  idn_xor_ro_t                                      xor_ro;
  logic            [CFG.AXI_DW-1:0]                 xor_ro_data;
  logic                                             xor_ro_valid;

  idn_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .reg_req_i      (reg_req),
      .reg_req_valid_i(reg_req_valid),
      .reg_req_ready_o(reg_req_ready),
      .reg_rsp_o      (reg_rsp),
      .reg_rsp_valid_o(reg_rsp_valid),
      .ctl_o          (ctl),
      .fetch_en_o     (fetch_en),
      .ring_regs_o    (ring_regs),
      .ring_stat_i    (ring_stat),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .err_ev_i       (err_ev),
      .err_ev_valid_i (err_ev_valid),
      .cpl_ev_i       (cpl_ev),
      .cpl_ev_valid_i (cpl_ev_valid),
      .dq_busy_i      (dq_busy),
      .idle_i         (!fe_busy),
      .irq_cpl_o      (irq_cpl_core),
      .irq_err_o      (irq_err_core),
      .xst_i          (xor_st),
      .xpoison_i      (xor_poison_ev)
  );

  idn_sync #(
      .WIDTH(2)
  ) u_irq_sync (
      .clk_i (clk_host_i),
      .rst_ni(rst_host_n),
      .d_i   ({irq_err_core, irq_cpl_core}),
      .q_o   ({irq_err_o, irq_cpl_o})
  );

  idn_axi_bridge #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi_bridge (
      .clk_host_i (clk_host_i),
      .rst_host_ni(rst_host_n),
      .m_axi_req_o(m_axi_req_o),
      .m_axi_rsp_i(m_axi_rsp_i),
      .clk_core_i (clk_core_i),
      .rst_core_ni(rst_core_n),
      .s_axi_req_i(core_axi_req),
      .s_axi_rsp_o(core_axi_rsp)
  );

  idn_axi_master #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .N_RD      (N_RD),
      .N_WR      (N_WR)
  ) u_axi_master (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_n),
      .rd_req_i      (rd_req),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_dat_o      (rd_dat),
      .rd_dat_valid_o(rd_dat_valid),
      .rd_dat_ready_i(rd_dat_ready),
      .wr_req_i      (wr_req),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_dat_i      (wr_dat),
      .wr_dat_valid_i(wr_dat_valid),
      .wr_dat_ready_o(wr_dat_ready),
      .wr_rsp_o      (wr_rsp),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_ready_i(wr_rsp_ready),
      .axi_req_o     (core_axi_req),
      .axi_rsp_i     (core_axi_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------------------
  // XOR engine: the front end registers the accumulates, the DMA's program fetch feeds
  // stream 0 and its delivery path stream 1, the DMA and the recovery engine poison, the
  // read-out unit reads contexts out to host memory and the DMA's parity fill into the
  // slots of parity programs (their context reads shared by idn_xor_rdsel), the register
  // file reads the status.
  idn_xor_poison_t                  rec_xpoison;
  logic                             rec_xpoison_valid;
  idn_xor_sw_t                      dma_xsw1;
  logic            [CFG.AXI_DW-1:0] dma_xsw1_data;
  logic                             dma_xsw1_valid;
  idn_xor_poison_t                  dma_xpoison;
  logic                             dma_xpoison_valid;
  idn_xor_cmd_t                     fe_xcmd;
  logic                             fe_xcmd_valid;
  logic                             fe_xrd_ready;
  logic            [IDN_XCTX_W-1:0] rdo_xrd_ctx;
  logic                             rdo_xrd_valid;
  logic                             rdo_req_ready;
  logic                             rdo_ro_ready;
  idn_tag_t                         rdo_sgl_tag;
  logic                             rdo_sgl_valid;
  idn_cpl_req_t                     rdo_cpl;
  logic                             rdo_cpl_valid;
  idn_tag_t                         fe_sgl_tag;
  logic                             fe_sgl_valid;
  logic                             fe_sgl_ready;
  logic                             fe_sgl_rsp_valid;
  idn_cpl_req_t                     fe_cpl_req;
  logic                             fe_cpl_req_valid;
  logic                             fe_cpl_req_ready;
  logic            [           1:0] sh_sgl_ready;
  logic            [           1:0] sh_sgl_rsp_valid;
  logic            [           1:0] sh_cpl_ready;
  idn_xro_req_t                     fe_xro;
  logic                             fe_xro_valid;
  idn_xor_sw_t                      dma_xsw0;
  logic            [CFG.AXI_DW-1:0] dma_xsw0_data;
  logic                             dma_xsw0_valid;
  logic            [IDN_XCTX_W-1:0] dma_xrd_ctx;
  logic                             dma_xrd_valid;
  logic                             dma_ro_ready;
  logic                             rdo_xrd_ready;
  logic            [           1:0] sel_rd_ready;
  logic            [IDN_XCTX_W-1:0] sel_xrd_ctx;
  logic                             sel_xrd_valid;
  logic            [           1:0] sel_ro_valid;
  logic                             sel_ro_ready;

  idn_fe #(
      .CFG       (CFG),
      .XCTX      (NXCTX),
      .XPRG      (1'b1),
      .XRO       (1'b1),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) u_fe (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .rd_req_o       (rd_req[RD_FETCH]),
      .rd_req_valid_o (rd_req_valid[RD_FETCH]),
      .rd_req_ready_i (rd_req_ready[RD_FETCH]),
      .rd_dat_i       (rd_dat[RD_FETCH]),
      .rd_dat_valid_i (rd_dat_valid[RD_FETCH]),
      .rd_dat_ready_o (rd_dat_ready[RD_FETCH]),
      .wr_req_o       (wr_req[WR_CPL]),
      .wr_req_valid_o (wr_req_valid[WR_CPL]),
      .wr_req_ready_i (wr_req_ready[WR_CPL]),
      .wr_dat_o       (wr_dat[WR_CPL]),
      .wr_dat_valid_o (wr_dat_valid[WR_CPL]),
      .wr_dat_ready_i (wr_dat_ready[WR_CPL]),
      .wr_rsp_i       (wr_rsp[WR_CPL]),
      .wr_rsp_valid_i (wr_rsp_valid[WR_CPL]),
      .wr_rsp_ready_o (wr_rsp_ready[WR_CPL]),
      .fetch_en_i     (fetch_en),
      .ctl_i          (ctl),
      .ring_regs_i    (ring_regs),
      .ring_stat_o    (ring_stat),
      .cmd_o          (cmd),
      .cmd_valid_o    (cmd_valid),
      .cmd_credit_i   (cmd_credit),
      .cpl_req_i      (fe_cpl_req),
      .cpl_req_valid_i(fe_cpl_req_valid),
      .cpl_req_ready_o(fe_cpl_req_ready),
      .sgl_tag_i      (fe_sgl_tag),
      .sgl_valid_i    (fe_sgl_valid),
      .sgl_ready_o    (fe_sgl_ready),
      .sgl_o          (sgl),
      .sgl_valid_o    (fe_sgl_rsp_valid),
      .abort_valid_i  (abort_valid),
      .abort_tag_i    (abort_tag),
      .err_ev_o       (err_ev[ERR_FE]),
      .err_ev_valid_o (err_ev_valid[ERR_FE]),
      .cpl_ev_o       (cpl_ev),
      .cpl_ev_valid_o (cpl_ev_valid),
      .busy_o         (fe_busy),
      .xcmd_o         (fe_xcmd),
      .xcmd_valid_o   (fe_xcmd_valid),
      .xcmd_ready_i   (xor_cmd_ready),
      .xst_i          (xor_st),
      .xrd_ctx_i      (sel_xrd_ctx),
      .xrd_valid_i    (sel_xrd_valid),
      .xrd_ready_o    (fe_xrd_ready),
      .xro_o          (fe_xro),
      .xro_valid_o    (fe_xro_valid),
      .xro_ready_i    (rdo_req_ready)
  );

  // ---------------------------------------------------------------------------------------
  // Die scheduler and recovery engine
  // ---------------------------------------------------------------------------------------
  assign dec_land = dec_job_valid & dec_job_ready;

  idn_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_core_n),
      .cmd_i             (cmd),
      .cmd_valid_i       (cmd_valid),
      .cmd_credit_o      (cmd_credit),
      .op_o              (op),
      .op_valid_o        (op_valid),
      .op_ready_i        (op_ready),
      .seq_room_i        (seq_room),
      .op_ev_i           (op_ev),
      .op_ev_valid_i     (op_ev_valid),
      .land_i            (dec_land),
      .rec_ev_o          (rec_ev),
      .rec_ev_valid_o    (rec_ev_valid),
      .rec_ev_ready_i    (rec_ev_ready),
      .retry_i           (retry),
      .retry_valid_i     (retry_valid),
      .retry_ready_o     (retry_ready),
      .res_req_o         (res_req),
      .res_req_valid_o   (res_req_valid),
      .res_req_ready_i   (res_req_ready),
      .res_rsp_i         (res_rsp),
      .res_rsp_valid_i   (res_rsp_valid),
      .res_rsp_ready_o   (res_rsp_ready),
      .buf_free_i        (buf_free_count),
      .buf_prog_room_i   (buf_prog_room),
      .res_rel_o         (res_rel),
      .res_rel_valid_o   (res_rel_valid),
      .res_rel_ready_i   (res_rel_ready),
      .prog_fetch_o      (prog_fetch),
      .prog_fetch_valid_o(prog_fetch_valid),
      .prog_fetch_ready_i(prog_fetch_ready),
      .prog_ready_tag_i  (prog_ready_tag),
      .prog_ready_valid_i(prog_ready_valid),
      .prog_ready_err_i  (prog_ready_err),
      .cb_i              (cb_done),
      .cb_valid_i        (cb_done_valid),
      .cb_ready_o        (cb_done_ready),
      .ctl_i             (ctl),
      .abort_valid_i     (abort_valid),
      .abort_tag_i       (abort_tag)
  );

  // ---------------------------------------------------------------------------------------
  // XOR engine
  // ---------------------------------------------------------------------------------------
  assign xor_sw[0] = dma_xsw0;
  assign xor_sw_data[0] = dma_xsw0_data;
  assign xor_sw_valid[0] = dma_xsw0_valid;
  assign xor_sw[1] = dma_xsw1;
  assign xor_sw_data[1] = dma_xsw1_data;
  assign xor_sw_valid[1] = dma_xsw1_valid;

  // The DMA's poisons and the recovery engine's outcomes reach the engine on two ports,
  // each taken in its cycle: no queue between them.
  assign xor_poison = dma_xpoison;
  assign xor_poison_valid = dma_xpoison_valid;
  // IRQ_STATUS.XOR_POISON: a poison on either port (an outcome without clean poisons).
  assign xor_poison_ev    = (dma_xpoison_valid && !dma_xpoison.clean) ||
                            (rec_xpoison_valid && !rec_xpoison.clean);

  idn_xor #(
      .CFG   (CFG),
      .word_t(logic [CFG.AXI_DW-1:0])
  ) u_xor (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_n),
      .cmd_i         (fe_xcmd),
      .cmd_valid_i   (fe_xcmd_valid),
      .cmd_ready_o   (xor_cmd_ready),
      .sw_i          (xor_sw),
      .sw_data_i     (xor_sw_data),
      .sw_valid_i    (xor_sw_valid),
      .sw_ready_o    (xor_sw_ready),
      .poison_i      (xor_poison),
      .poison_valid_i(xor_poison_valid),
      .pout_i        (rec_xpoison),
      .pout_valid_i  (rec_xpoison_valid),
      .ro_o          (xor_ro),
      .ro_data_o     (xor_ro_data),
      .ro_valid_o    (xor_ro_valid),
      .ro_ready_i    (sel_ro_ready),
      .st_o          (xor_st)
  );

  // Context reads of the read-out unit (0) and the parity fill (1), read-out beats routed
  // back in the order the reads were taken.
  idn_xor_rdsel #(
      .DEPTH(4)
  ) u_xor_rdsel (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_n),
      .rd_ctx_i  ({dma_xrd_ctx, rdo_xrd_ctx}),
      .rd_valid_i({dma_xrd_valid, rdo_xrd_valid}),
      .rd_ready_o(sel_rd_ready),
      .rd_ctx_o  (sel_xrd_ctx),
      .rd_valid_o(sel_xrd_valid),
      .rd_ready_i(fe_xrd_ready),
      .ro_last_i (xor_ro.last),
      .ro_valid_i(xor_ro_valid),
      .ro_ready_o(sel_ro_ready),
      .ro_valid_o(sel_ro_valid),
      .ro_ready_i({dma_ro_ready, rdo_ro_ready})
  );
  assign rdo_xrd_ready = sel_rd_ready[0];

  // XOR read-out unit (opcode 11): scatter-list lookup and completions shared with the DMA
  // and the recovery engine, its own AXI write client.
  idn_xor_rdo #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) u_xor_rdo (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_n),
      .req_i         (fe_xro),
      .req_valid_i   (fe_xro_valid),
      .req_ready_o   (rdo_req_ready),
      .abort_valid_i (abort_valid),
      .abort_tag_i   (abort_tag),
      .sgl_tag_o     (rdo_sgl_tag),
      .sgl_valid_o   (rdo_sgl_valid),
      .sgl_ready_i   (sh_sgl_ready[1]),
      .sgl_i         (sgl),
      .sgl_valid_i   (sh_sgl_rsp_valid[1]),
      .xrd_ctx_o     (rdo_xrd_ctx),
      .xrd_valid_o   (rdo_xrd_valid),
      .xrd_ready_i   (rdo_xrd_ready),
      .ro_i          (xor_ro),
      .ro_data_i     (xor_ro_data),
      .ro_valid_i    (sel_ro_valid[0]),
      .ro_ready_o    (rdo_ro_ready),
      .wr_req_o      (wr_req[WR_XRO]),
      .wr_req_valid_o(wr_req_valid[WR_XRO]),
      .wr_req_ready_i(wr_req_ready[WR_XRO]),
      .wr_dat_o      (wr_dat[WR_XRO]),
      .wr_dat_valid_o(wr_dat_valid[WR_XRO]),
      .wr_dat_ready_i(wr_dat_ready[WR_XRO]),
      .wr_rsp_i      (wr_rsp[WR_XRO]),
      .wr_rsp_valid_i(wr_rsp_valid[WR_XRO]),
      .wr_rsp_ready_o(wr_rsp_ready[WR_XRO]),
      .cpl_o         (rdo_cpl),
      .cpl_valid_o   (rdo_cpl_valid),
      .cpl_ready_i   (sh_cpl_ready[1])
  );

  idn_xor_share u_xor_share (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .sgl_tag_i      ({rdo_sgl_tag, sgl_tag}),
      .sgl_valid_i    ({rdo_sgl_valid, sgl_valid}),
      .sgl_ready_o    (sh_sgl_ready),
      .sgl_rsp_valid_o(sh_sgl_rsp_valid),
      .sgl_tag_o      (fe_sgl_tag),
      .sgl_valid_o    (fe_sgl_valid),
      .sgl_ready_i    (fe_sgl_ready),
      .sgl_rsp_valid_i(fe_sgl_rsp_valid),
      .cpl_i          ({rdo_cpl, cpl_req}),
      .cpl_valid_i    ({rdo_cpl_valid, cpl_req_valid}),
      .cpl_ready_o    (sh_cpl_ready),
      .cpl_o          (fe_cpl_req),
      .cpl_valid_o    (fe_cpl_req_valid),
      .cpl_ready_i    (fe_cpl_req_ready)
  );
  assign sgl_ready     = sh_sgl_ready[0];
  assign sgl_rsp_valid = sh_sgl_rsp_valid[0];
  assign cpl_req_ready = sh_cpl_ready[0];

  idn_rec #(
      .CFG(CFG)
  ) u_rec (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .cmd_i          (cmd),
      .cmd_valid_i    (cmd_valid),
      .dec_job_i      (dec_job),
      .dec_land_i     (dec_land),
      .sec_res_i      (sec_res),
      .sec_res_valid_i(sec_res_valid),
      .sec_res_ready_o(sec_res_ready),
      .ev_i           (rec_ev),
      .ev_valid_i     (rec_ev_valid),
      .ev_ready_o     (rec_ev_ready),
      .dma_ev_i       (dma_ev),
      .dma_ev_valid_i (dma_ev_valid),
      .dma_ev_ready_o (dma_ev_ready),
      .deliver_o      (deliver),
      .deliver_valid_o(deliver_valid),
      .deliver_ready_i(deliver_ready),
      .free_o         (free_req[FREE_REC]),
      .free_valid_o   (free_valid[FREE_REC]),
      .free_ready_i   (free_ready[FREE_REC]),
      .retry_o        (retry),
      .retry_valid_o  (retry_valid),
      .retry_ready_i  (retry_ready),
      .cb_o           (cb_done),
      .cb_valid_o     (cb_done_valid),
      .cb_ready_i     (cb_done_ready),
      .cpl_req_o      (cpl_req),
      .cpl_req_valid_o(cpl_req_valid),
      .cpl_req_ready_i(cpl_req_ready),
      .err_ev_o       (err_ev[ERR_REC]),
      .err_ev_valid_o (err_ev_valid[ERR_REC]),
      .ctl_i          (ctl),
      .abort_valid_i  (abort_valid),
      .abort_tag_i    (abort_tag),
      .xpoison_o      (rec_xpoison),
      .xpoison_valid_o(rec_xpoison_valid)
  );

  // ---------------------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    idn_chan #(
        .CFG      (CFG),
        .CH       (c),
        .buf_req_t(buf_req_t),
        .buf_rsp_t(buf_rsp_t),
        .phy_req_t(phy_req_t),
        .phy_rsp_t(phy_rsp_t)
    ) u_chan (
        .clk_i          (clk_core_i),
        .rst_ni         (rst_core_n),
        .op_i           (op[c]),
        .op_valid_i     (op_valid[c]),
        .op_ready_o     (op_ready[c]),
        .die_room_o     (seq_room[c*CFG.DIES_PER_CH+:CFG.DIES_PER_CH]),
        .op_ev_o        (op_ev[c]),
        .op_ev_valid_o  (op_ev_valid[c]),
        .phy_req_o      (phy_req_o[c]),
        .phy_rsp_i      (phy_rsp_i[c]),
        .buf_req_o      (buf_req[c]),
        .buf_req_valid_o(buf_req_valid[c]),
        .buf_req_ready_i(buf_req_ready[c]),
        .buf_rsp_i      (buf_rsp[c]),
        .buf_rsp_valid_i(buf_rsp_valid[c]),
        .nxt_slot_o     (nxt_slot[c]),
        .nxt_valid_o    (nxt_valid[c]),
        .nxt_ready_i    (nxt_ready[c]),
        .nxt_rsp_i      (nxt_rsp[c]),
        .nxt_rsp_valid_i(nxt_rsp_valid[c]),
        .free_o         (free_req[c]),
        .free_valid_o   (free_valid[c]),
        .free_ready_i   (free_ready[c]),
        .dec_job_o      (dec_job[c]),
        .dec_job_valid_o(dec_job_valid[c]),
        .dec_job_ready_i(dec_job_ready[c]),
        .ctl_i          (ctl),
        .abort_valid_i  (abort_valid),
        .abort_tag_i    (abort_tag),
        .dq_busy_o      (dq_busy[c])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Buffer manager
  // ---------------------------------------------------------------------------------------
  idn_buf #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_buf (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .req_i          (buf_req),
      .req_valid_i    (buf_req_valid),
      .req_ready_o    (buf_req_ready),
      .rsp_o          (buf_rsp),
      .rsp_valid_o    (buf_rsp_valid),
      .res_req_i      (res_req),
      .res_req_valid_i(res_req_valid),
      .res_req_ready_o(res_req_ready),
      .res_rsp_o      (res_rsp),
      .res_rsp_valid_o(res_rsp_valid),
      .res_rsp_ready_i(res_rsp_ready),
      .nxt_slot_i     (nxt_slot),
      .nxt_valid_i    (nxt_valid),
      .nxt_ready_o    (nxt_ready),
      .nxt_rsp_o      (nxt_rsp),
      .nxt_rsp_valid_o(nxt_rsp_valid),
      .free_i         (free_req),
      .free_valid_i   (free_valid),
      .free_ready_o   (free_ready),
      .rel_i          (res_rel),
      .rel_valid_i    (res_rel_valid),
      .rel_ready_o    (res_rel_ready),
      .ctl_i          (ctl),
      .free_count_o   (buf_free_count),
      .prog_room_o    (buf_prog_room)
  );

  // ---------------------------------------------------------------------------------------
  // Codec
  // ---------------------------------------------------------------------------------------
  idn_codec #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .syn_job_t(syn_job_t),
      .loc_job_t(loc_job_t),
      .err_blk_t(err_blk_t)
  ) u_codec (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .dec_job_i       (dec_job),
      .dec_job_valid_i (dec_job_valid),
      .dec_job_ready_o (dec_job_ready),
      .enc_job_i       (enc_job),
      .enc_job_valid_i (enc_job_valid),
      .enc_job_ready_o (enc_job_ready),
      .buf_req_o       (buf_req[CLI_CORR:CLI_LANE]),
      .buf_req_valid_o (buf_req_valid[CLI_CORR:CLI_LANE]),
      .buf_req_ready_i (buf_req_ready[CLI_CORR:CLI_LANE]),
      .buf_rsp_i       (buf_rsp[CLI_CORR:CLI_LANE]),
      .buf_rsp_valid_i (buf_rsp_valid[CLI_CORR:CLI_LANE]),
      .sec_res_o       (sec_res),
      .sec_res_valid_o (sec_res_valid),
      .sec_res_ready_i (sec_res_ready),
      .enc_done_o      (enc_done),
      .enc_done_valid_o(enc_done_valid),
      .enc_done_ready_i(enc_done_ready),
      .ctl_i           (ctl),
      .abort_valid_i   (abort_valid),
      .abort_tag_i     (abort_tag)
  );

  // ---------------------------------------------------------------------------------------
  // DMA
  // ---------------------------------------------------------------------------------------
  idn_dma #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t)
  ) u_dma (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_core_n),
      .rd_req_o          (rd_req[RD_DMA]),
      .rd_req_valid_o    (rd_req_valid[RD_DMA]),
      .rd_req_ready_i    (rd_req_ready[RD_DMA]),
      .rd_dat_i          (rd_dat[RD_DMA]),
      .rd_dat_valid_i    (rd_dat_valid[RD_DMA]),
      .rd_dat_ready_o    (rd_dat_ready[RD_DMA]),
      .wr_req_o          (wr_req[WR_DMA]),
      .wr_req_valid_o    (wr_req_valid[WR_DMA]),
      .wr_req_ready_i    (wr_req_ready[WR_DMA]),
      .wr_dat_o          (wr_dat[WR_DMA]),
      .wr_dat_valid_o    (wr_dat_valid[WR_DMA]),
      .wr_dat_ready_i    (wr_dat_ready[WR_DMA]),
      .wr_rsp_i          (wr_rsp[WR_DMA]),
      .wr_rsp_valid_i    (wr_rsp_valid[WR_DMA]),
      .wr_rsp_ready_o    (wr_rsp_ready[WR_DMA]),
      .bufr_req_o        (buf_req[CLI_DMA_R]),
      .bufr_req_valid_o  (buf_req_valid[CLI_DMA_R]),
      .bufr_req_ready_i  (buf_req_ready[CLI_DMA_R]),
      .bufr_rsp_i        (buf_rsp[CLI_DMA_R]),
      .bufr_rsp_valid_i  (buf_rsp_valid[CLI_DMA_R]),
      .bufw_req_o        (buf_req[CLI_DMA_W]),
      .bufw_req_valid_o  (buf_req_valid[CLI_DMA_W]),
      .bufw_req_ready_i  (buf_req_ready[CLI_DMA_W]),
      .bufw_rsp_i        (buf_rsp[CLI_DMA_W]),
      .bufw_rsp_valid_i  (buf_rsp_valid[CLI_DMA_W]),
      .nxt_slot_o        (nxt_slot[NXT_DMA]),
      .nxt_valid_o       (nxt_valid[NXT_DMA]),
      .nxt_ready_i       (nxt_ready[NXT_DMA]),
      .nxt_rsp_i         (nxt_rsp[NXT_DMA]),
      .nxt_rsp_valid_i   (nxt_rsp_valid[NXT_DMA]),
      .free_o            (free_req[FREE_DMA]),
      .free_valid_o      (free_valid[FREE_DMA]),
      .free_ready_i      (free_ready[FREE_DMA]),
      .prog_fetch_i      (prog_fetch),
      .prog_fetch_valid_i(prog_fetch_valid),
      .prog_fetch_ready_o(prog_fetch_ready),
      .enc_job_o         (enc_job),
      .enc_job_valid_o   (enc_job_valid),
      .enc_job_ready_i   (enc_job_ready),
      .enc_done_i        (enc_done),
      .enc_done_valid_i  (enc_done_valid),
      .enc_done_ready_o  (enc_done_ready),
      .prog_ready_tag_o  (prog_ready_tag),
      .prog_ready_valid_o(prog_ready_valid),
      .prog_ready_err_o  (prog_ready_err),
      .deliver_i         (deliver),
      .deliver_valid_i   (deliver_valid),
      .deliver_ready_o   (deliver_ready),
      .dma_ev_o          (dma_ev),
      .dma_ev_valid_o    (dma_ev_valid),
      .dma_ev_ready_i    (dma_ev_ready),
      .sgl_tag_o         (sgl_tag),
      .sgl_valid_o       (sgl_valid),
      .sgl_ready_i       (sgl_ready),
      .sgl_i             (sgl),
      .sgl_valid_i       (sgl_rsp_valid),
      .abort_valid_i     (abort_valid),
      .abort_tag_i       (abort_tag),
      .cmd_valid_i       (cmd_valid),
      .cmd_tag_i         (cmd.tag),
      .xsw1_o            (dma_xsw1),
      .xsw1_data_o       (dma_xsw1_data),
      .xsw1_valid_o      (dma_xsw1_valid),
      .xsw1_ready_i      (xor_sw_ready[1]),
      .xpoison_o         (dma_xpoison),
      .xpoison_valid_o   (dma_xpoison_valid),
      .xsw0_o            (dma_xsw0),
      .xsw0_data_o       (dma_xsw0_data),
      .xsw0_valid_o      (dma_xsw0_valid),
      .xsw0_ready_i      (xor_sw_ready[0]),
      .xrd_ctx_o         (dma_xrd_ctx),
      .xrd_valid_o       (dma_xrd_valid),
      .xrd_ready_i       (sel_rd_ready[1]),
      .ro_i              (xor_ro),
      .ro_data_i         (xor_ro_data),
      .ro_valid_i        (sel_ro_valid[1]),
      .ro_ready_o        (dma_ro_ready)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // The scheduler offers an operation to a channel only for a die whose sequencer context
  // takes it at once, so no die of a channel waits behind another die's operation.
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CH; c++) begin : g_sva_room
    a_op_room :
    assert property (@(posedge clk_core_i) disable iff (!rst_core_n)
      op_valid[c] |-> seq_room[c*CFG.DIES_PER_CH+int'(op[c].ldie)]);
  end
`endif

endmodule
