// idn_seq_beat: step execution of the channel sequencer's bus engine.
// Function: for the step of the running job (idn_seq_step), the beat of this cycle and
//   whether the step ends: command and address bytes (the confirm and poll opcodes chosen
//   by plane, cache and retry flags; 85h col col before a data-input sector after a hole),
//   data-in beats from the PHY adapter's transmit FIFO or the four features bytes, the
//   short data output of a status, ID or features read, the plane loop back of a two-plane
//   operation (after T_WB and R/B#, or the die's timeout), the sector scan for the first
//   column, and the beats of a read's data output from idn_seq_runs; then the bus cycle of
//   these beats towards the PHY adapter (CLE, ALE, WE#, RE#, DQ, DQS enable, receive flags).
//   After a timeout in the plane loop's wait (mute) the job's remaining steps issue no beat:
//   a program's remaining data leaves the transmit FIFO unsent. A suspend command is sent
//   only while the die's synchronized R/B# is low: with R/B# high in its step the step ends
//   without a beat (susp_drop_o), since the operation to suspend has finished.
// Latency: combinational from the job and step registers and the timing predicates.
// Handshakes: txq_ready_o takes a transmit FIFO word in the cycle of its data-in beat.
module idn_seq_beat #(
    parameter  idn_pkg::idn_cfg_t CFG   = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       B     = CFG.PHY_BEATS,
    localparam int unsigned       D     = CFG.DIES_PER_CH,
    localparam int unsigned       SPP   = idn_pkg::idn_spp(CFG),
    localparam int unsigned       POS_W = (SPP > 1) ? $clog2(SPP) : 1
) (
    input idn_pkg::idn_ctl_t ctl_i,
    // Job and step state of the bus engine
    input logic step_en_i,  // in B_STEP
    input idn_chan_pkg::idn_chan_job_t job_i,
    input idn_chan_pkg::idn_chan_step_t stp_i,
    input logic plane_i,
    input logic [POS_W-1:0] scan_pos_i,
    input logic [idn_chan_pkg::CH_COL_W-1:0] col_i,
    // Selected sectors of the current plane
    input logic [idn_pkg::IDN_SECT_W:0] pcnt_i,
    // Change write column beats issued; data-in burst started; short read issued
    input logic [1:0] wc_i,
    input logic din_open_i,
    input logic dseq_wait_i,
    // Timing predicates (idn_seq_tim)
    input logic ok_ca_i,
    input logic ok_din_i,
    input logic ok_dout_i,
    input logic ok_twb_i,
    // Synchronized R/B# (1: ready); the job's die has timed out; no beats after that
    input logic [D-1:0] rb_i,
    input logic tmo_i,
    input logic mute_i,
    // Data output of a read (idn_seq_runs)
    input logic rn_ca_i,
    input logic rn_cmd_i,
    input logic [7:0] rn_byte_i,
    input logic rn_ccs_i,
    input logic rn_issue_i,
    input logic rn_done_i,
    input logic [B-1:0] rn_re_mask_i,
    input logic rn_rx_first_i,
    input logic rn_rx_last_i,
    // Short data output returned
    input logic rxs_valid_i,
    // PHY adapter transmit FIFO
    input logic txq_valid_i,
    output logic txq_ready_o,
    input logic [B-1:0][7:0] txq_dq_i,
    input logic [B-1:0] txq_be_i,
    input logic txq_last_i,
    input logic txq_jump_i,
    input idn_chan_pkg::idn_chan_col_t txq_col_i,
    // Beats of this cycle and the step's end
    output logic beat_ca_o,
    output logic beat_cmd_o,
    output logic beat_din_o,
    output logic beat_re_o,
    output logic step_done_o,
    output logic step_jump_o,  // plane loop
    output logic susp_drop_o,  // suspend command step ended without its beat (R/B# high)
    output logic rb_wait_o,  // the plane loop waits for the die (T_WB, R/B#)
    output logic [4:0] jump_to_o,
    output logic scan_adv_o,
    output logic ccs_set_o,
    // Bytes of a short data output: status 1, ID and features 4
    output logic [7:0] bytes_n_o,
    // Bus cycle towards the PHY adapter (CE# comes from the bus engine)
    output logic bus_cle_o,
    output logic bus_ale_o,
    output logic [B-1:0] bus_we_o,
    output logic [B-1:0] bus_re_o,
    output logic [B-1:0][7:0] bus_dq_o,
    output logic bus_dqs_oe_o,
    output logic bus_rx_seq_o,
    output logic bus_rx_first_o,
    output logic bus_rx_last_o
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned IW = (D > 1) ? $clog2(D) : 1;
  localparam logic [1:0] WC_DONE = 2'd3;  // 85h and both column bytes issued

  idn_opt_e                cmd_opt;
  logic     [         7:0] cmd_code;
  logic                    last_plane;
  logic     [     SPP-1:0] scan_mask;
  logic     [CH_ROW_W-1:0] row;
  logic     [         7:0] ca_byte;
  logic                    susp_rdy;

  assign last_plane = plane_i || !job_i.cop.op.plane_mask[1];
  assign scan_mask  = job_i.cop.op.sect_mask[IDN_SPP_MAX*plane_i+:SPP];
  assign row        = job_i.cop.row[(job_i.jk==CH_JOB_POLL)?job_i.pp : plane_i];

  // Command opcode: plane and cache confirms, the poll command.
  always_comb begin
    cmd_opt = stp_i.opt;
    if (stp_i.st == ST_CONFIRM) begin
      if (job_i.cop.op.kind == IDN_NOP_PROGRAM) begin
        cmd_opt = !last_plane ? IDN_OPT_PROG_2PLANE :
                  (job_i.cop.op.cache ? IDN_OPT_CACHE_PROG : IDN_OPT_PROG_2);
      end else begin
        cmd_opt = !last_plane ? IDN_OPT_READ_2PLANE :
                  (job_i.c31 ? IDN_OPT_CACHE_SEQ : IDN_OPT_READ_2);
      end
    end else if ((job_i.jk == CH_JOB_POLL) && !job_i.use78) begin
      cmd_opt = IDN_OPT_READ_STATUS;
    end
  end
  assign cmd_code = ctl_i.opt[cmd_opt].code;

  // The die of a suspend start shows ready: its program or erase has ended (or ends within
  // the synchronizer latency, which R/B# cannot show sooner). Checked in the command step
  // itself, so a suspend that waited for the bus behind another die's job is not sent to a
  // finished die. Job and R/B# come from registers.
  assign susp_rdy = (job_i.jk == CH_JOB_START) && !job_i.c3f &&
      (job_i.cop.op.kind == IDN_NOP_SUSPEND) && rb_i[job_i.ldie[IW-1:0]];

  // Bytes of a short data output: status 1, ID and features 4.
  assign bytes_n_o = ((job_i.jk == CH_JOB_POLL) ||
                    (job_i.cop.op.kind == IDN_NOP_READ_STATUS)) ? 8'd1 : 8'd4;

  always_comb begin
    beat_ca_o   = 1'b0;
    beat_cmd_o  = 1'b0;
    beat_din_o  = 1'b0;
    beat_re_o   = 1'b0;
    ca_byte     = cmd_code;
    step_done_o = 1'b0;
    step_jump_o = 1'b0;
    susp_drop_o = 1'b0;
    rb_wait_o   = 1'b0;
    jump_to_o   = '0;
    scan_adv_o  = 1'b0;
    ccs_set_o   = 1'b0;
    txq_ready_o = 1'b0;
    if (step_en_i) begin
      unique case (stp_i.st)
        ST_END:  ;
        ST_SCAN: begin
          if (scan_mask[scan_pos_i] || (scan_pos_i == POS_W'(SPP - 1))) begin
            step_done_o = 1'b1;
          end else begin
            scan_adv_o = 1'b1;
          end
        end
        ST_CMD, ST_CONFIRM: begin
          if (mute_i) begin
            step_done_o = 1'b1;
          end else if (susp_rdy) begin
            step_done_o = 1'b1;
            susp_drop_o = 1'b1;
          end else if (ok_ca_i) begin
            beat_ca_o = 1'b1;
            beat_cmd_o = 1'b1;
            ca_byte = cmd_code;
            step_done_o = 1'b1;
          end
        end
        ST_COL0, ST_COL1, ST_ROW0, ST_ROW1, ST_ROW2, ST_FADDR: begin
          if (((job_i.jk == CH_JOB_POLL) && !job_i.use78) || mute_i) begin
            step_done_o = 1'b1;  // read status (70h) has no address
          end else if (ok_ca_i) begin
            beat_ca_o   = 1'b1;
            step_done_o = 1'b1;
            unique case (stp_i.st)
              ST_COL0: ca_byte = col_i[7:0];
              ST_COL1: ca_byte = col_i[15:8];
              ST_ROW0: ca_byte = row[7:0];
              ST_ROW1: ca_byte = row[15:8];
              ST_ROW2: ca_byte = row[23:16];
              default: ca_byte = job_i.cop.op.feat_addr;
            endcase
          end
        end
        ST_DIN_TX: begin
          if (pcnt_i == '0) begin
            step_done_o = 1'b1;  // a plane without selected sectors sends no data
          end else if (mute_i) begin
            txq_ready_o = txq_valid_i;
            step_done_o = txq_valid_i && txq_last_i;
          end else if (txq_valid_i && txq_jump_i && (wc_i != WC_DONE)) begin
            // Change write column: the die keeps the data already in its register and takes
            // the next bytes from the new column.
            if (ok_ca_i) begin
              beat_ca_o  = 1'b1;
              beat_cmd_o = (wc_i == 2'd0);
              ccs_set_o  = (wc_i == 2'd2);
              unique case (wc_i)
                2'd0:    ca_byte = ctl_i.opt[IDN_OPT_CHG_WCOL].code;
                2'd1:    ca_byte = txq_col_i[7:0];
                default: ca_byte = txq_col_i[15:8];
              endcase
            end
          end else if (txq_valid_i && ((din_open_i && (wc_i == 2'd0)) || ok_din_i)) begin
            beat_din_o  = 1'b1;
            txq_ready_o = 1'b1;
            step_done_o = txq_last_i;
          end
        end
        ST_DIN_FEAT: begin
          if (ok_din_i) begin
            beat_din_o  = 1'b1;
            step_done_o = 1'b1;
          end
        end
        ST_DOUT_SEQ: begin
          if (dseq_wait_i) begin
            step_done_o = rxs_valid_i;
          end else if (ok_dout_i) begin
            beat_re_o = 1'b1;
          end
        end
        ST_PLANE, ST_PLANE_NW: begin
          if (last_plane) begin
            step_done_o = 1'b1;
          end else begin
            rb_wait_o = (stp_i.st == ST_PLANE);
            if ((stp_i.st == ST_PLANE_NW) || (ok_twb_i && rb_i[job_i.ldie[IW-1:0]]) || tmo_i ||
                mute_i) begin
              step_jump_o = 1'b1;
              jump_to_o   = 5'd0;
            end
          end
        end
        ST_RUNS: begin
          beat_ca_o = rn_ca_i;
          beat_cmd_o = rn_cmd_i;
          ca_byte = rn_byte_i;
          ccs_set_o = rn_ccs_i;
          beat_re_o = rn_issue_i;
          step_done_o = rn_done_i;
        end
        default: ;
      endcase
    end
  end

  // Bus cycle
  always_comb begin
    bus_cle_o      = beat_ca_o && beat_cmd_o;
    bus_ale_o      = beat_ca_o && !beat_cmd_o;
    bus_we_o       = '0;
    bus_re_o       = '0;
    bus_dq_o       = '0;
    bus_dqs_oe_o   = beat_din_o;
    bus_rx_seq_o   = 1'b0;
    bus_rx_first_o = 1'b0;
    bus_rx_last_o  = 1'b0;
    if (beat_ca_o) begin
      bus_we_o[0] = 1'b1;
      bus_dq_o[0] = ca_byte;
    end
    if (beat_din_o) begin
      if (stp_i.st == ST_DIN_TX) begin
        bus_we_o = txq_be_i;
        bus_dq_o = txq_dq_i;
      end else begin
        bus_we_o[3:0] = 4'hF;
        for (int unsigned j = 0; j < 4; j++) begin
          bus_dq_o[j] = job_i.cop.op.feat_data[8*j+:8];
        end
      end
    end
    if (beat_re_o) begin
      if (rn_issue_i) begin
        bus_re_o       = rn_re_mask_i;
        bus_rx_first_o = rn_rx_first_i;
        bus_rx_last_o  = rn_rx_last_i;
      end else begin
        for (int unsigned j = 0; j < B; j++) begin
          bus_re_o[j] = (8'(j) < bytes_n_o);
        end
        bus_rx_seq_o = 1'b1;
      end
    end
  end
endmodule
