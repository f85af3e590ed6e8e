// idn_seq_bus: bus engine of the channel sequencer.
// Function: runs bus jobs (operation start, status poll, data output, channel reset of one
//   die) as lists of steps (command, address, data-in, data-out, waits), selects the die's
//   CE# (T_CH before CE# high, T_CS after CE# low) and spaces every beat by the NAND timing
//   registers (T_CA, T_ADL, T_WHR, T_CCS, T_RR, T_RHW; T_WB plus the R/B# synchronizer
//   latency before R/B# is trusted). Data output streams PHY_BEATS bytes per cycle against
//   receive credits, a sector area after the other, one column change per run of selected
//   sectors; an abort of the plane's tag cuts it at the next cycle. Data input drains the
//   PHY adapter's transmit FIFO, with 85h col col before a sector after a hole. At a sector
//   boundary of a data output (ins_open_o) status polls of other dies (each once) and at
//   most one read, erase, reset or features start (not before the last sector) run one after
//   another, CE# switching to each die, and the output resumes with a column change. A wait
//   for the die in a job (the plane loop after 32h or 11h) ends at the die's timeout; the
//   rest of the job issues no beat (a program's remaining data leaves the transmit FIFO
//   unsent). Timing: idn_seq_tim; step beats: idn_seq_beat; read data output: idn_seq_runs.
// Latency: one beat per cycle at most; a job ends one cycle after its last step.
// Handshakes: job valid/ready (ready in the idle state, and with ins_open_o for an
//   insertable job of another die); results are one-cycle pulses; walker descriptors
//   valid/ready; receive descriptors pushed with the sector's first data-out cycle (the PHY
//   adapter's queue always has room); transmit FIFO valid/ready.
module idn_seq_bus #(
    parameter  idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       B   = CFG.PHY_BEATS,
    localparam int unsigned       D   = CFG.DIES_PER_CH
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  idn_pkg::idn_ctl_t                                           ctl_i,
    // Job from the die arbiter, result to the die contexts
    input  idn_chan_pkg::idn_chan_job_t                                 job_i,
    input  logic                                                        job_valid_i,
    output logic                                                        job_ready_o,
    output idn_chan_pkg::idn_chan_jres_t                                jres_o,
    output logic                                                        jres_valid_o,
    output logic                                                        idle_o,
    output logic                                                        ins_open_o,
    // A start may be inserted now (none yet at this boundary, two sectors or more left)
    output logic                                                        ins_start_ok_o,
    // Dies whose status poll has been inserted at this boundary (no second one)
    output logic                         [                  D-1:0]      ins_pdone_o,
    // A read's data output job runs or is paused (the dies check R/B# every cycle)
    output logic                                                        out_run_o,
    // An insertable start waits; a status poll of a die not in ins_pdone_o waits
    input  logic                                                        ins_req_i,
    input  logic                                                        ins_poll_i,
    // Sector walker
    output logic                                                        wk_start_o,
    output logic                                                        wk_prog_o,
    output idn_chan_pkg::idn_chan_op_t                                  wk_cop_o,
    input  logic                                                        wk_busy_i,
    input  idn_chan_pkg::idn_chan_wd_t                                  wd_i,
    input  logic                                                        wd_valid_i,
    output logic                                                        wd_ready_o,
    // A program plane's confirm command (or its muted step) and its slot count (checks only:
    // program slots are released as the PHY adapter reads them, idn_seq)
    output logic                                                        release_o,
    output logic                         [  idn_pkg::IDN_SECT_W:0]      release_cnt_o,
    // Bus cycle towards the PHY adapter
    output logic                                                        bus_ce_en_o,
    output logic                         [idn_pkg::IDN_LDIE_W-1:0]      bus_ce_die_o,
    output logic                                                        bus_cle_o,
    output logic                                                        bus_ale_o,
    output logic                         [                  B-1:0]      bus_we_o,
    output logic                         [                  B-1:0]      bus_re_o,
    output logic                         [                  B-1:0][7:0] bus_dq_o,
    output logic                                                        bus_dqs_oe_o,
    output logic                                                        bus_rx_seq_o,
    output logic                                                        bus_rx_first_o,
    output logic                                                        bus_rx_last_o,
    // PHY adapter receive side
    output idn_chan_pkg::idn_chan_rxd_t                                 rxd_o,
    output logic                                                        rxd_valid_o,
    input  logic                                                        rxd_ready_i,
    input  logic                                                        rxs_valid_i,
    input  logic                         [                  B-1:0][7:0] rxs_dq_i,
    input  logic                                                        rx_busy_i,
    output logic                                                        cut_o,
    input  logic                                                        cr_avail_i,
    output logic                                                        cr_take_o,
    // PHY adapter transmit side
    input  logic                                                        txq_valid_i,
    output logic                                                        txq_ready_o,
    input  logic                         [                  B-1:0][7:0] txq_dq_i,
    input  logic                         [                  B-1:0]      txq_be_i,
    input  logic                                                        txq_last_i,
    input  logic                                                        txq_jump_i,
    input  idn_chan_pkg::idn_chan_col_t                                 txq_col_i,
    // Synchronized R/B# (1: ready)
    input  logic                         [                  D-1:0]      rb_i,
    // Die timeouts (held until the channel reset); the running job waits in its plane loop
    // for the die's R/B# (registered, per die): the die context's timer runs
    input  logic                         [                  D-1:0]      tmo_i,
    output logic                         [                  D-1:0]      rb_wait_o,
    // Abort by tag
    input  logic                                                        abort_valid_i,
    input  idn_pkg::idn_tag_t                                           abort_tag_i
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned POS_W = (SPP > 1) ? $clog2(SPP) : 1;
  localparam int unsigned IW = (D > 1) ? $clog2(D) : 1;

  if (B < 4) begin : g_check_beats
    $fatal(1, "idn_seq_bus: features and ID need four beats in one cycle");
  end

  // A start is inserted into a data output only with at least this many sectors of the
  // output left: with one left the start waits less than a sector's output, which is about
  // what the pause costs in bus time. A status poll is inserted also at the boundary before
  // the last sector: its die's end of busy is bounded by one sector's output.
  localparam int unsigned INS_MIN_LEFT = 2;

  typedef enum logic [2:0] {
    B_IDLE,
    B_CE_OFF,
    B_CE_ON,
    B_STEP,
    B_DONE
  } bstate_e;
  // ---------------------------------------------------------------------------------------
  // Job and step state
  // ---------------------------------------------------------------------------------------
  bstate_e bst_q;
  idn_chan_job_t job_q;
  logic [4:0] step_q;
  logic plane_q;
  logic [1:0] cut_q;
  logic [CH_RES_W-1:0] res_q;
  logic dseq_wait_q;  // data-out cycle of a short read issued
  logic din_open_q;  // data-in burst started
  logic [1:0] wc_q;  // change write column beats issued before the head group
  logic [POS_W-1:0] scan_pos_q;
  logic [CH_COL_W-1:0] scan_col_q;
  logic [CH_COL_W-1:0] col_q;
  logic ce_en_q;
  logic [IDN_LDIE_W-1:0] ce_die_q;
  logic [1:0][IDN_SECT_W:0] pcnt_q;  // selected sectors per plane
  logic abort_q;
  idn_tag_t abort_tag_q;
  logic accept;
  logic acc_new;  // job accepted in the idle state
  logic acc_ins;  // job of another die accepted at a boundary of a data output
  // Inserted job: while it runs, the data output job waits in xjob_q.
  logic paused_q;
  idn_chan_job_t xjob_q;
  logic [1:0] xpmask;  // planes and tags of the data output job, running or paused
  idn_tag_t [1:0] xtag;
  logic xrd;  // the data output job of a read is running or paused
  // An output resumed at this boundary: no start before the next sector's first request
  logic ins_used_q;
  logic start_used_q;  // a start was inserted at this boundary
  logic [D-1:0] pdone_q;  // dies polled at this boundary
  logic chain;  // an inserted job ends: the next insert of the same pause may follow
  logic resume_cc_q;  // output resumed: a column change goes before the next request
  logic resume;
  logic rn_bound;
  logic ins_take;  // a job is inserted at this boundary (ins_open_o with a request it takes)
  logic [IDN_SECT_W+1:0] left_q;  // sectors of the data output whose descriptor is not taken

  idn_chan_step_t stp;
  logic ok_ca;
  logic ok_din;
  logic ok_dout;
  logic ok_ce_off;
  logic ok_twb;
  logic fast_first;
  logic [1:0] abort_hit;
  logic [7:0] bytes_n;

  // Step of the job in this cycle (step lists per job kind).
  idn_seq_step u_step (
      .jk_i  (job_q.jk),
      .kind_i(job_q.cop.op.kind),
      .c3f_i (job_q.c3f),
      .step_i(step_q),
      .step_o(stp)
  );

  // A single-plane read whose page is still in the page register starts its output at the
  // column of its read command: no column change for its first run. After a cache read
  // command the data sits in the cache register and every run gets a column change.
  assign fast_first = !(&job_q.cop.op.plane_mask) && !job_q.nofast;

  // An abort cuts the data output job also while an inserted job runs.
  assign xpmask = paused_q ? xjob_q.cop.op.plane_mask : job_q.cop.op.plane_mask;
  assign xtag = paused_q ? xjob_q.cop.op.tag : job_q.cop.op.tag;
  assign xrd = paused_q || ((job_q.jk == CH_JOB_XFER) && (job_q.cop.op.kind == IDN_NOP_READ));

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      abort_hit[p] = abort_q && xrd && xpmask[p] && (xtag[p] == abort_tag_q);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Step execution (idn_seq_beat): the beat of this cycle and whether the step ends.
  // ---------------------------------------------------------------------------------------
  logic         beat_ca;  // command or address beat issued
  logic         beat_cmd;
  logic         beat_din;
  logic         beat_re;
  logic         step_done;
  logic         step_jump;  // plane loop back
  logic         susp_drop;  // suspend command step ended without its beat (R/B# high)
  logic         susp_drop_q;  // the running suspend job sent no command
  logic         rb_wait;  // the plane loop waits for the die
  logic         job_tmo;  // the running job's die has timed out
  logic         mute_q;  // the job timed out in its plane loop: no further beats
  logic [D-1:0] rb_wait_q;
  logic [  4:0] jump_to;
  logic         scan_adv;
  logic         ccs_set;
  // Data output of a read (step ST_RUNS)
  logic         r_issue;
  logic         rn_done;
  logic         rn_ca;
  logic         rn_cmd;
  logic [  7:0] rn_byte;
  logic         rn_ccs;
  logic [B-1:0] re_mask;
  logic         rx_first;
  logic         rx_last;
  logic         rn_disc;  // discarded descriptor of a cut plane: a drop descriptor

  idn_seq_runs #(
      .CFG(CFG)
  ) u_runs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctl_i           (ctl_i),
      .start_i         (acc_new),
      .resume_i        (resume),
      .active_i        ((bst_q == B_STEP) && (stp.st == ST_RUNS) && !ins_take),
      .area_i          (job_q.cop.area),
      .row_i           (job_q.cop.row),
      .two_plane_i     (&job_q.cop.op.plane_mask),
      .fast_first_i    (fast_first),
      .cut_i           (cut_q),
      .ok_ca_i         (ok_ca),
      .ok_dout_i       (ok_dout),
      .cr_avail_i      (cr_avail_i),
      .wd_valid_i      (wd_valid_i),
      .wd_plane_i      (wd_i.plane),
      .wd_plane_first_i(wd_i.plane_first),
      .wd_run_first_i  (wd_i.run_first),
      .wd_col_i        (wd_i.col),
      .wd_ready_o      (wd_ready_o),
      .wk_busy_i       (wk_busy_i),
      .done_o          (rn_done),
      .bound_o         (rn_bound),
      .beat_ca_o       (rn_ca),
      .beat_cmd_o      (rn_cmd),
      .ca_byte_o       (rn_byte),
      .ccs_set_o       (rn_ccs),
      .issue_o         (r_issue),
      .re_mask_o       (re_mask),
      .rx_first_o      (rx_first),
      .rx_last_o       (rx_last),
      .cut_o           (cut_o),
      .disc_o          (rn_disc),
      .drop_ready_i    (rxd_ready_i)
  );

  idn_seq_beat #(
      .CFG(CFG)
  ) u_beat (
      .ctl_i         (ctl_i),
      .step_en_i     (bst_q == B_STEP),
      .job_i         (job_q),
      .stp_i         (stp),
      .plane_i       (plane_q),
      .scan_pos_i    (scan_pos_q),
      .col_i         (col_q),
      .pcnt_i        (pcnt_q[plane_q]),
      .wc_i          (wc_q),
      .din_open_i    (din_open_q),
      .dseq_wait_i   (dseq_wait_q),
      .ok_ca_i       (ok_ca),
      .ok_din_i      (ok_din),
      .ok_dout_i     (ok_dout),
      .ok_twb_i      (ok_twb),
      .rb_i          (rb_i),
      .tmo_i         (job_tmo),
      .mute_i        (mute_q),
      .rn_ca_i       (rn_ca),
      .rn_cmd_i      (rn_cmd),
      .rn_byte_i     (rn_byte),
      .rn_ccs_i      (rn_ccs),
      .rn_issue_i    (r_issue),
      .rn_done_i     (rn_done),
      .rn_re_mask_i  (re_mask),
      .rn_rx_first_i (rx_first),
      .rn_rx_last_i  (rx_last),
      .rxs_valid_i   (rxs_valid_i),
      .txq_valid_i   (txq_valid_i),
      .txq_ready_o   (txq_ready_o),
      .txq_dq_i      (txq_dq_i),
      .txq_be_i      (txq_be_i),
      .txq_last_i    (txq_last_i),
      .txq_jump_i    (txq_jump_i),
      .txq_col_i     (txq_col_i),
      .beat_ca_o     (beat_ca),
      .beat_cmd_o    (beat_cmd),
      .beat_din_o    (beat_din),
      .beat_re_o     (beat_re),
      .step_done_o   (step_done),
      .step_jump_o   (step_jump),
      .susp_drop_o   (susp_drop),
      .rb_wait_o     (rb_wait),
      .jump_to_o     (jump_to),
      .scan_adv_o    (scan_adv),
      .ccs_set_o     (ccs_set),
      .bytes_n_o     (bytes_n),
      .bus_cle_o     (bus_cle_o),
      .bus_ale_o     (bus_ale_o),
      .bus_we_o      (bus_we_o),
      .bus_re_o      (bus_re_o),
      .bus_dq_o      (bus_dq_o),
      .bus_dqs_oe_o  (bus_dqs_oe_o),
      .bus_rx_seq_o  (bus_rx_seq_o),
      .bus_rx_first_o(bus_rx_first_o),
      .bus_rx_last_o (bus_rx_last_o)
  );

  // A wait for the die inside a job ends at the die's timeout; the rest of the job is mute.
  assign job_tmo   = tmo_i[job_q.ldie[IW-1:0]];
  assign rb_wait_o = rb_wait_q;

  // A suspend start whose die showed ready in the command step (idn_seq_beat) ends without
  // its command; its result tells the die context, which drops the suspend.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mute_q      <= 1'b0;
      susp_drop_q <= 1'b0;
      rb_wait_q   <= '0;
    end else begin
      if (accept || resume || (bst_q == B_DONE)) mute_q <= 1'b0;
      else if (rb_wait && job_tmo) mute_q <= 1'b1;
      if (accept || resume || (bst_q == B_DONE)) susp_drop_q <= 1'b0;
      else if (susp_drop) susp_drop_q <= 1'b1;
      rb_wait_q <= '0;
      if (rb_wait && !job_tmo) rb_wait_q[job_q.ldie[IW-1:0]] <= 1'b1;
    end
  end

  // Bus cycle: CE# of the engine, the beats from the step execution
  assign bus_ce_en_o  = ce_en_q;
  assign bus_ce_die_o = ce_die_q;

  assign rxd_valid_o  = (r_issue && rx_first) || rn_disc;
  always_comb begin
    rxd_o      = wd_i.rxd;
    rxd_o.drop = rn_disc;
  end
  assign cr_take_o = r_issue;
  // A muted confirm (after a timeout in the plane loop) ends its plane's data input too.
  assign release_o = (beat_cmd || (mute_q && step_done)) && (stp.st == ST_CONFIRM) &&
      (job_q.cop.op.kind == IDN_NOP_PROGRAM);
  assign release_cnt_o = pcnt_q[plane_q];

  // ---------------------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------------------
  logic bus_beat;

  // Jobs are inserted only at a sector boundary of a data output; the arbiter offers only
  // the insertable jobs of other dies then (polls, read starts, short starts: command,
  // address, one data-in cycle or one status byte, no walker, no credit). A pause runs
  // inserted jobs back to back: in the result cycle of one (B_DONE) the next may be taken,
  // so every die whose poll is due goes at the same boundary, each die once (pdone_q), and
  // at most one start per boundary. The output moves on by a sector after at most one poll
  // per other die and one start. After a resume the boundary stays open for polls of the
  // dies not yet polled (their R/B# rose during the CE# switch back), not for a start.
  assign chain = (bst_q == B_DONE) && paused_q;
  assign ins_open_o = (((bst_q == B_STEP) && (stp.st == ST_RUNS) && !paused_q && rn_bound) ||
      chain) && (left_q != '0);
  assign ins_start_ok_o = (left_q >= (IDN_SECT_W + 2)'(INS_MIN_LEFT)) && !ins_used_q &&
      !start_used_q;
  assign ins_pdone_o = pdone_q;
  assign job_ready_o = (bst_q == B_IDLE) || ins_open_o;
  assign accept = job_valid_i && job_ready_o;
  assign acc_new = accept && (bst_q == B_IDLE);
  assign acc_ins = accept && (bst_q != B_IDLE);
  // The output holds in the boundary cycle when an insertable job waits; this takes the
  // request flags of the die contexts, not the arbiter's grant, in front of the data path.
  assign ins_take = ins_open_o && (ins_poll_i || (ins_start_ok_o && ins_req_i));
  assign resume = chain && !acc_ins;
  assign idle_o = (bst_q == B_IDLE);
  assign out_run_o = xrd && (bst_q != B_IDLE);
  assign bus_beat = beat_ca || beat_din || beat_re;
  assign jres_valid_o = (bst_q == B_DONE);
  assign jres_o = '{ldie: job_q.ldie, jk: job_q.jk, bytes: res_q, susp_drop: susp_drop_q};
  assign wk_start_o   = acc_new &&
      (((job_i.jk == CH_JOB_START) && (job_i.cop.op.kind == IDN_NOP_PROGRAM)) ||
       ((job_i.jk == CH_JOB_XFER) && (job_i.cop.op.kind == IDN_NOP_READ)));
  assign wk_prog_o = (job_i.jk == CH_JOB_START);
  assign wk_cop_o = job_i.cop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bst_q   <= B_IDLE;
      ce_en_q <= 1'b0;
    end else begin
      unique case (bst_q)
        B_IDLE: begin
          if (accept) begin
            if (ce_en_q && (ce_die_q == job_i.ldie)) bst_q <= B_STEP;
            else if (ce_en_q) bst_q <= B_CE_OFF;
            else bst_q <= B_CE_ON;
          end
        end
        B_CE_OFF: begin
          if (ok_ce_off) begin
            ce_en_q <= 1'b0;
            bst_q   <= B_CE_ON;
          end
        end
        B_CE_ON: begin
          ce_en_q <= 1'b1;
          bst_q   <= B_STEP;
        end
        B_STEP: begin
          // The inserted job's die is never the outputting one: CE# switches.
          if (acc_ins) bst_q <= B_CE_OFF;
          else if (stp.st == ST_END) bst_q <= B_DONE;
        end
        // B_DONE: result pulse; after an inserted job CE# switches to the next inserted
        // job's die, or back to the output.
        default: bst_q <= paused_q ? B_CE_OFF : B_IDLE;
      endcase
    end
  end

  // Pause and resume of a data output around its inserted jobs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paused_q     <= 1'b0;
      ins_used_q   <= 1'b0;
      start_used_q <= 1'b0;
      pdone_q      <= '0;
      resume_cc_q  <= 1'b0;
    end else begin
      if (acc_ins) paused_q <= 1'b1;
      else if (resume) paused_q <= 1'b0;
      // A boundary ends with the next sector's first request.
      if (acc_new || (r_issue && rx_first)) begin
        ins_used_q   <= 1'b0;
        start_used_q <= 1'b0;
        pdone_q      <= '0;
      end else begin
        if (resume) ins_used_q <= 1'b1;
        if (acc_ins && (job_i.jk != CH_JOB_POLL)) start_used_q <= 1'b1;
        if (acc_ins && (job_i.jk == CH_JOB_POLL)) pdone_q[job_i.ldie[IW-1:0]] <= 1'b1;
      end
      if (acc_new || (ccs_set && (stp.st == ST_RUNS))) resume_cc_q <= 1'b0;
      else if (resume) resume_cc_q <= 1'b1;
    end
  end

  // Sectors left of a data output: its selected sectors, one less per descriptor taken
  // (requested or discarded).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (acc_new) begin
      left_q <= (IDN_SECT_W + 2)'(idn_chan_popcnt32(job_i.cop.op.sect_mask &
          {{16{job_i.cop.op.plane_mask[1]}}, {16{job_i.cop.op.plane_mask[0]}}}));
    end else if (wd_ready_o && (left_q != '0)) begin
      left_q <= left_q - (IDN_SECT_W + 2)'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bst_q == B_CE_ON) begin
      ce_die_q <= job_q.ldie;
    end
  end

  // Step sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= '0;
      plane_q     <= 1'b0;
      cut_q       <= '0;
      dseq_wait_q <= 1'b0;
      din_open_q  <= 1'b0;
      wc_q        <= '0;
      scan_pos_q  <= '0;
      scan_col_q  <= '0;
    end else if (accept || resume) begin
      if (resume) begin
        step_q  <= '0;
        plane_q <= !xjob_q.cop.op.plane_mask[0];
      end else begin
        step_q  <= 5'd0;
        plane_q <= !job_i.cop.op.plane_mask[0];
      end
      // The cut planes belong to the data output job and keep growing while it is paused.
      cut_q       <= acc_new ? job_i.cut : (cut_q | abort_hit);
      dseq_wait_q <= 1'b0;
      din_open_q  <= 1'b0;
      wc_q        <= '0;
      scan_pos_q  <= '0;
      scan_col_q  <= '0;
    end else begin
      cut_q <= cut_q | abort_hit;
      if (step_jump) begin
        step_q  <= jump_to;
        plane_q <= 1'b1;
      end else if (step_done) begin
        step_q <= step_q + 5'd1;
      end
      if (step_done || step_jump) begin
        dseq_wait_q <= 1'b0;
        din_open_q  <= 1'b0;
        wc_q        <= '0;
        scan_pos_q  <= '0;
        scan_col_q  <= '0;
      end else begin
        if (beat_re && !r_issue) dseq_wait_q <= 1'b1;
        if (beat_din) din_open_q <= 1'b1;
        if (beat_din) wc_q <= '0;
        else if (beat_ca && (stp.st == ST_DIN_TX)) wc_q <= wc_q + 2'd1;
        if (scan_adv) begin
          scan_pos_q <= scan_pos_q + POS_W'(1);
          scan_col_q <= scan_col_q + CH_COL_W'(job_q.cop.area);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q <= job_i;
    end else if (resume) begin
      job_q <= xjob_q;
    end
    if (acc_ins && !paused_q) begin
      xjob_q <= job_q;
    end
    if (accept) begin
      pcnt_q[0] <= (IDN_SECT_W + 1)'(idn_chan_popcnt32({16'h0, job_i.cop.op.sect_mask[15:0]}));
      pcnt_q[1] <= (IDN_SECT_W + 1)'(idn_chan_popcnt32({16'h0, job_i.cop.op.sect_mask[31:16]}));
    end
    if (stp.st == ST_SCAN && step_done) begin
      col_q <= scan_col_q;
    end
    if (accept || resume) begin
      res_q <= '0;
    end else if (dseq_wait_q && rxs_valid_i) begin
      for (int unsigned j = 0; j < 4; j++) begin
        res_q[8*j+:8] <= (8'(j) < bytes_n) ? rxs_dq_i[j] : 8'h00;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // NAND timing counters and abort register
  // ---------------------------------------------------------------------------------------
  idn_seq_tim u_tim (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ctl_i      (ctl_i),
      .accept_i   (acc_new),
      .ce_on_i    (bst_q == B_CE_ON),
      .xfer_i     (job_q.jk == CH_JOB_XFER),
      .beat_ca_i  (beat_ca),
      .beat_din_i (beat_din),
      .beat_re_i  (beat_re),
      .ccs_set_i  (ccs_set),
      .rx_busy_i  (rx_busy_i),
      .ok_ca_o    (ok_ca),
      .ok_din_o   (ok_din),
      .ok_dout_o  (ok_dout),
      .ok_ce_off_o(ok_ce_off),
      .ok_twb_o   (ok_twb)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_valid_i) begin
      abort_tag_q <= abort_tag_i;
    end
  end

`ifndef SYNTHESIS
  // The data output job, running or paused
  logic [IDN_LDIE_W-1:0] ojob_ldie;
  idn_chan_job_e ojob_jk;
  assign ojob_ldie = paused_q ? xjob_q.ldie : job_q.ldie;
  assign ojob_jk   = paused_q ? xjob_q.jk : job_q.jk;
  a_beat_ce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_beat |-> ce_en_q);
  a_rxd_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rxd_valid_o && !rxd_o.drop |-> rxd_ready_i);
  a_rxd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rxd_valid_o && !rxd_ready_i |=> rxd_valid_o && $stable(
      rxd_o
  ));
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cr_take_o |-> cr_avail_i);
  a_walker_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wk_start_o |-> !wk_busy_i);
  a_seq_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rxs_valid_i |-> (bst_q == B_STEP) && (stp.st == ST_DOUT_SEQ) && dseq_wait_q);
  a_ce_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_en_q && $past(
      ce_en_q
  ) |-> $stable(
      ce_die_q
  ));
  a_ins_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_ins |-> idn_chan_ins_job(
      job_i
  ) && (job_i.ldie != ojob_ldie) && (ojob_jk == CH_JOB_XFER) &&
      (ins_start_ok_o || (job_i.jk == CH_JOB_POLL)));
  // Each die is polled once per boundary; at most one start per boundary.
  a_ins_poll_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_ins && (job_i.jk == CH_JOB_POLL) |-> !pdone_q[job_i.ldie[IW-1:0]]);
  a_ins_start_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_ins && (job_i.jk != CH_JOB_POLL) |-> !start_used_q && !ins_used_q);
  // An inserted job takes no receive credit and no descriptor, starts no walk, and its short
  // return (a status byte) comes while it waits for it.
  a_ins_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    paused_q |-> !cr_take_o && !rxd_valid_o && !wk_start_o && !txq_ready_o);
  a_ins_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_take == acc_ins);
  a_resume_cc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_issue |-> !resume_cc_q);
  a_paused_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    paused_q |-> !r_issue && !rn_disc && !wd_ready_o && !cut_o);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  // A wait for the die inside a job ends by the limit of the operation's kind (the die
  // context's timer loads as the wait begins and counts every cycle of it), and after a
  // timeout in the wait the job issues no beat.
  logic [idn_pkg::IDN_TMR_W:0] chk_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_wait_q <= '0;
    else if (rb_wait && !step_jump) chk_wait_q <= chk_wait_q + 1'b1;
    else chk_wait_q <= '0;
  end
  a_wait_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rb_wait |-> chk_wait_q <= {1'b0, ctl_i.tmo[(job_q.cop.op.kind == IDN_NOP_PROGRAM) ?
      IDN_TMO_PROG : IDN_TMO_READ]} + (IDN_TMR_W + 1)'(4));
  a_mute_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mute_q |-> !bus_beat && job_tmo);
  // A suspend command beat goes to its die only while the die's synchronized R/B# is low
  // (R/B# rising within the synchronizer latency before it cannot be seen); a suspend job
  // that sent no command says so in its result, and only a suspend job does.
  logic chk_susp_job;
  assign chk_susp_job = (job_q.jk == CH_JOB_START) && !job_q.c3f &&
      (job_q.cop.op.kind == IDN_NOP_SUSPEND);
  a_susp_rb_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_cmd && (bst_q == B_STEP) && chk_susp_job |-> !rb_i[job_q.ldie[IW-1:0]]);
  a_susp_drop_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (susp_drop || (jres_valid_o && jres_o.susp_drop)) |-> chk_susp_job && !bus_beat);
`endif

endmodule
