// idn_chien: Chien search engine, MPCN-based, LANE_W positions per cycle.
// Function: searches the reversed locator sigma~(x) of one sector at alpha^j for
//   j = 0 .. n'-1 only (no dummy search: the roots of sigma~ are the error locators).
//   Coefficient j >= 1 is held in the power basis of alpha^j (loaded through its inverse
//   basis transformer) and advanced by the sub-LFSR of its minimal polynomial M_j unrolled
//   LANE_W steps; a grouped basis transformer per position q (eq. 33 of the reference
//   document) sums the states into sigma~(alpha^(j+q)). Positions are searched from j = 0
//   upward, so blocks leave from the END of the area backwards: block B-1 first, block 0
//   last. Every block is emitted (zero masks included; the correction unit folds them in
//   order), the last one flagged, then the root count, offered once the last block has
//   left the output FIFO. Positions above n'-1 (front pad of block 0) never count.
// Latency: accept to the first block in the output FIFO 3 cycles, then one block per
//   cycle; the next sector is accepted after the last search cycle (one idle cycle).
// Handshakes: loc_i, blk_o, done_o valid/ready. blk_o is a FIFO output; done_o a register.
module idn_chien #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type loc_job_t = logic,
    parameter type err_blk_t = logic,
    localparam int unsigned ZB_W = (CFG.LANE_W > 8) ? $clog2(CFG.LANE_W / 8) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Reversed locator of one sector (deg <= t)
    input loc_job_t loc_i,
    input logic loc_valid_i,
    output logic loc_ready_o,
    // Error blocks, from block B-1 down to block 0
    output err_blk_t blk_o,
    output logic blk_last_o,  // block 0 of the sector
    output logic [ZB_W-1:0] blk_zb_o,  // front pad bytes z/8 of the sector
    output logic blk_valid_o,
    input logic blk_ready_i,
    // Root count and context, after the sector's last block
    output idn_codec_pkg::idn_chien_done_t done_o,
    output logic done_valid_o,
    input logic done_ready_i
);

  localparam int unsigned M = CFG.GF_M;
  localparam int unsigned P = CFG.LANE_W;
  localparam int unsigned PB = P / 8;  // bytes per block
  localparam int unsigned TM = CFG.T_MAX;
  localparam int unsigned NB_W = idn_pkg::IDN_EBLK_W;
  localparam int unsigned FIFO_D = 6;
  localparam int unsigned PC_W = $clog2(P + 1);
  localparam int unsigned RC_W = idn_pkg::IDN_CBITS_W;
  localparam int unsigned SD_W = TM * M;  // concatenated state
  localparam bit TAB_DC = (M == 14) && (P == 64) && (CFG.SECTOR_BYTES == 1024) && (TM == 72);
  localparam bit TAB_BOOT = (M == 13) && (P == 16) && (CFG.SECTOR_BYTES == 512) && (TM == 8);
  localparam bit TAB_2K = (M == 15) && (P == 64) && (CFG.SECTOR_BYTES == 2048) && (TM == 72);

  typedef logic [M-1:0] gf_t;

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_chien: illegal configuration");
  end
  if (!(TAB_DC || TAB_BOOT || TAB_2K)) begin : g_check_tab
    $fatal(1, "idn_chien: no generated table for this field, lane width, S and t_max");
  end
  if ((P & (P - 1)) != 0) begin : g_check_p
    $fatal(1, "idn_chien: LANE_W must be a power of two");
  end
  if (idn_pkg::idn_lane_blocks_max(CFG) >= (1 << NB_W)) begin : g_check_nb
    $fatal(1, "idn_chien: block index does not fit IDN_EBLK_W");
  end

  // ---------------------------------------------------------------------------------------
  // Constant tables (generated, see rtl/codec/gen/gen_chien_tables.py)
  // ---------------------------------------------------------------------------------------
  function automatic logic [M*M-1:0] tab_ibt(int unsigned j);
    if (TAB_DC) return (M * M)'(idn_chien_tab_m14_p64_s1024_t72::IBT[j]);
    if (TAB_2K) return (M * M)'(idn_chien_tab_m15_p64_s2048_t72::IBT[j]);
    return (M * M)'(idn_chien_tab_m13_p16_s512_t8::IBT[j]);
  endfunction

  function automatic logic [M*M-1:0] tab_step(int unsigned j);
    if (TAB_DC) return (M * M)'(idn_chien_tab_m14_p64_s1024_t72::STEP[j]);
    if (TAB_2K) return (M * M)'(idn_chien_tab_m15_p64_s2048_t72::STEP[j]);
    return (M * M)'(idn_chien_tab_m13_p16_s512_t8::STEP[j]);
  endfunction

  // Columns of a GF(2) matrix with rows b of the packed form (bit b*M+k): column k holds
  // bit b*M+k in bit b (elaboration only)
  function automatic logic [M-1:0][M-1:0] mat_cols(logic [M*M-1:0] mat);
    logic [M-1:0][M-1:0] c;
    gf_t col;
    for (int unsigned k = 0; k < M; k++) begin
      for (int unsigned b = 0; b < M; b++) begin
        col[b] = mat[b*M+k];
      end
      c[k] = col;
    end
    return c;
  endfunction

  // GF(2) matrix times vector, summed by columns: bit k of v adds column k. The same XOR
  // matrix as one parity per row, written so that a simulator evaluates M word operations.
  function automatic gf_t mat_vec(logic [M-1:0][M-1:0] cols, gf_t v);
    gf_t r;
    r = '0;
    for (int unsigned k = 0; k < M; k++) begin
      r ^= {M{v[k]}} & cols[k];
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sector geometry from t: A(t) bytes, B = ceil(A / PB) blocks, zB = B PB - A pad bytes
  // ---------------------------------------------------------------------------------------
  logic [    15:0] area_in;
  logic [NB_W-1:0] nblk_in;
  logic [ZB_W-1:0] zb_in;

  assign area_in = idn_codec_pkg::idn_area_bytes_sig(CFG, loc_i.ctx.job.t);
  assign nblk_in = NB_W'((area_in + 16'(PB - 1)) >> $clog2(PB));
  assign zb_in   = ZB_W'(~area_in + 16'd1);

  // ---------------------------------------------------------------------------------------
  // Search state
  // ---------------------------------------------------------------------------------------
  logic act_q;
  logic [NB_W-1:0] c_q;  // search cycle: positions c*P .. c*P+P-1
  logic [NB_W-1:0] nblk_q;
  logic [ZB_W-1:0] zb_q;
  idn_pkg::idn_slot_t slot_q;
  gf_t loc0_q;
  gf_t [TM-1:0] d_q;  // d_q[j-1]: coefficient j in the basis of alpha^j
  idn_codec_pkg::idn_chien_done_t info_q;  // context of the sector in the pipeline tail
  // Context of the sector being searched; moves to info_q at its last search cycle, so the
  // next sector can load while the pipeline tail finishes
  idn_pkg::idn_dec_ctx_t ctx_hold_q;
  logic [idn_pkg::IDN_T_W-1:0] deg_hold_q;

  logic accept;
  logic adv;
  logic last_cyc;

  // Pipeline registers
  logic s1_v_q;
  logic s1_last_q;
  logic [NB_W-1:0] s1_blk_q;
  logic [P-1:0] s1_vmask_q;
  logic [ZB_W-1:0] s1_zb_q;
  idn_pkg::idn_slot_t s1_slot_q;
  gf_t [P-1:0] s1_e_q;
  logic s2_v_q;
  logic s2_last_q;
  logic [NB_W-1:0] s2_blk_q;
  logic [ZB_W-1:0] s2_zb_q;
  idn_pkg::idn_slot_t s2_slot_q;
  logic [P-1:0] s2_root_q;
  // Root count and output
  logic [RC_W-1:0] rc_q;
  idn_codec_pkg::idn_chien_done_t done_q;
  logic done_valid_q;
  logic [$clog2(FIFO_D+1)-1:0] fifo_cnt;
  logic fifo_in_ready;

  // The next locator is taken in the last search cycle of the current one: no bubble.
  assign loc_ready_o = !act_q || (adv && last_cyc);
  assign accept      = loc_valid_i && loc_ready_o;
  assign last_cyc    = (c_q == nblk_q - 1'b1);
  // Global advance: room in the FIFO for everything in flight, and no second root count
  // while one is still waiting
  assign adv         = (32'(fifo_cnt) + 3 <= FIFO_D) && !(done_valid_q && s2_v_q && s2_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
      c_q   <= '0;
    end else if (accept) begin
      act_q <= 1'b1;
      c_q   <= '0;
    end else if (act_q && adv) begin
      c_q <= c_q + 1'b1;
      if (last_cyc) begin
        act_q <= 1'b0;
      end
    end
  end

  // Initial state through the inverse basis transformers, then P sub-LFSR steps per cycle
  for (genvar j = 1; j <= TM; j++) begin : g_coef
    localparam logic [M-1:0][M-1:0] IBT_J = mat_cols(tab_ibt(j - 1));
    localparam logic [M-1:0][M-1:0] STEP_J = mat_cols(tab_step(j - 1));
    always_ff @(posedge clk_i) begin
      if (accept) begin
        d_q[j-1] <= mat_vec(IBT_J, loc_i.loc[j]);
      end else if (act_q && adv) begin
        d_q[j-1] <= mat_vec(STEP_J, d_q[j-1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      loc0_q     <= loc_i.loc[0];
      nblk_q     <= nblk_in;
      zb_q       <= zb_in;
      slot_q     <= loc_i.ctx.job.slot;
      ctx_hold_q <= loc_i.ctx;
      deg_hold_q <= loc_i.deg;
    end
    if (act_q && adv && last_cyc) begin
      info_q.ctx   <= ctx_hold_q;
      info_q.deg   <= deg_hold_q;
      info_q.roots <= '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: grouped basis transformers, sigma~(alpha^(cP+q)) for q = 0 .. P-1
  // ---------------------------------------------------------------------------------------
  // Bit b of position q: loc0[b] plus the parity of the concatenated state under mask
  // EV[q*M+b] of the generated table. One constant XOR matrix, evaluated in the enabled
  // branch of the stage register; the loop over the constant table keeps a simulator's
  // model small. One branch per generated table (their widths differ).
  if (TAB_DC) begin : g_ev_dc
    function automatic logic [P*M-1:0] ev_par(logic [SD_W-1:0] d);
      for (int unsigned i = 0; i < P * M; i++) begin
        ev_par[i] = ^(d & idn_chien_tab_m14_p64_s1024_t72::EV[i]);
      end
    endfunction
    always_ff @(posedge clk_i) begin
      if (adv && act_q) begin
        s1_e_q <= {P{loc0_q}} ^ ev_par(d_q);
      end
    end
  end else if (TAB_2K) begin : g_ev_2k
    function automatic logic [P*M-1:0] ev_par(logic [SD_W-1:0] d);
      for (int unsigned i = 0; i < P * M; i++) begin
        ev_par[i] = ^(d & idn_chien_tab_m15_p64_s2048_t72::EV[i]);
      end
    endfunction
    always_ff @(posedge clk_i) begin
      if (adv && act_q) begin
        s1_e_q <= {P{loc0_q}} ^ ev_par(d_q);
      end
    end
  end else begin : g_ev_boot
    function automatic logic [P*M-1:0] ev_par(logic [SD_W-1:0] d);
      for (int unsigned i = 0; i < P * M; i++) begin
        ev_par[i] = ^(d & idn_chien_tab_m13_p16_s512_t8::EV[i]);
      end
    endfunction
    always_ff @(posedge clk_i) begin
      if (adv && act_q) begin
        s1_e_q <= {P{loc0_q}} ^ ev_par(d_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
    end else if (adv) begin
      s1_v_q <= act_q;
      s2_v_q <= s1_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && act_q) begin
      s1_last_q  <= last_cyc;
      s1_blk_q   <= nblk_q - 1'b1 - c_q;
      // the top block (searched last) holds 8 zB pad positions above n'-1
      s1_vmask_q <= last_cyc ? ({P{1'b1}} >> {zb_q, 3'b000}) : {P{1'b1}};
      s1_zb_q    <= zb_q;
      s1_slot_q  <= slot_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: zero detection; block mask bit q = position (B-1-b) P + q (bit P-1 earliest)
  // ---------------------------------------------------------------------------------------
  logic [P-1:0] root;
  for (genvar q = 0; q < P; q++) begin : g_root
    assign root[q] = (s1_e_q[q] == '0) && s1_vmask_q[q];
  end

  always_ff @(posedge clk_i) begin
    if (adv && s1_v_q) begin
      s2_root_q <= root;
      s2_last_q <= s1_last_q;
      s2_blk_q  <= s1_blk_q;
      s2_zb_q   <= s1_zb_q;
      s2_slot_q <= s1_slot_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: output FIFO and root count
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    err_blk_t        blk;
    logic            last;
    logic [ZB_W-1:0] zb;
  } bout_t;

  bout_t            fifo_in;
  bout_t            fifo_out;
  logic             push;
  logic  [PC_W-1:0] pc;
  logic  [  RC_W:0] rc_sum;

  assign push             = adv && s2_v_q;
  assign fifo_in.blk.slot = s2_slot_q;
  assign fifo_in.blk.blk  = s2_blk_q;
  assign fifo_in.blk.mask = s2_root_q;
  assign fifo_in.last     = s2_last_q;
  assign fifo_in.zb       = s2_zb_q;

  idn_fifo #(
      .T    (bout_t),
      .DEPTH(FIFO_D)
  ) u_blk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(blk_valid_o),
      .out_ready_i(blk_ready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_cnt)
  );

  assign blk_o      = fifo_out.blk;
  assign blk_last_o = fifo_out.last;
  assign blk_zb_o   = fifo_out.zb;

  idn_popcount #(
      .WIDTH(P)
  ) u_pc (
      .in_i (s2_root_q),
      .cnt_o(pc)
  );

  assign rc_sum = (RC_W + 1)'(rc_q) + (RC_W + 1)'(pc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_q         <= '0;
      done_valid_q <= 1'b0;
    end else begin
      if (push) begin
        rc_q <= s2_last_q ? '0 : (rc_sum[RC_W] ? '1 : rc_sum[RC_W-1:0]);
      end
      if (push && s2_last_q) begin
        done_valid_q <= 1'b1;
      end else if (done_valid_o && done_ready_i) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && s2_last_q) begin
      done_q       <= info_q;
      done_q.roots <= rc_sum[RC_W] ? '1 : rc_sum[RC_W-1:0];
    end
  end

  // The root count is offered only once the sector's last block has left the FIFO, so the
  // consumer sees it after every block of the sector. At most one last block is in the
  // FIFO: a second one waits in stage 2 while a root count is pending.
  logic last_in_fifo_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_in_fifo_q <= 1'b0;
    end else if (push && s2_last_q) begin
      last_in_fifo_q <= 1'b1;
    end else if (blk_valid_o && blk_ready_i && blk_last_o) begin
      last_in_fifo_q <= 1'b0;
    end
  end

  assign done_o       = done_q;
  assign done_valid_o = done_valid_q && !last_in_fifo_q;

`ifndef SYNTHESIS
  a_blk_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blk_valid_o && !blk_ready_i |=> blk_valid_o && $stable(
      blk_o
  ));
  a_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  // The advance rule keeps room for everything in flight: no push is ever refused
  a_one_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && s2_last_q |-> !last_in_fifo_q);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_in_ready);
  // A located sector never has a degree above t
  a_deg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> !loc_i.deg_over_t && (loc_i.deg <= loc_i.ctx.job.t));
  // Every sector emits exactly nblk blocks: the last flag comes with block 0
  a_last_blk0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (s2_last_q == (s2_blk_q == '0)));
`endif

endmodule
