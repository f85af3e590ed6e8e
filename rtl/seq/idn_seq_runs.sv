// idn_seq_runs: data output of a read in the channel sequencer's bus engine (step ST_RUNS).
// Function: takes the sector walker's descriptors in order; before each run of contiguous
//   selected sectors issues a column change (05h col col E0h, or 06h col col row row row E0h
//   for the first run of a plane of a two-plane read; none for the first run of a single-
//   plane read whose page is still in the page register), then requests PHY_BEATS bytes per
//   cycle against receive credits, the last cycle of a sector area only its remaining
//   bytes. A plane whose tag is cut stops at the next cycle boundary (cut_o pulse for the
//   open sector) and its remaining descriptors are discarded, each passed on to the PHY
//   adapter as a drop descriptor (disc_o, taken with drop_ready_i) so that its slot gets a
//   dropped decode job. Done when the walker is idle and no descriptor is left. bound_o
//   marks a sector boundary, where the bus engine may pause the output for a job of
//   another die (between sectors, before a column change's first beat, or after its last
//   beat before the sector's first request); after resume_i the next sector starts with a
//   column change (06h form for a two-plane read).
// Latency: combinational beats from registers; one beat per cycle.
// Handshakes: descriptors valid/ready (taken with their sector's first request, or on
//   discard); disc_o valid (not depending on drop_ready_i) until drop_ready_i; active_i
//   gates every beat; start_i (job accepted) clears the state; resume_i is a pulse.
module idn_seq_runs #(
    parameter  idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       B   = CFG.PHY_BEATS
) (
    input logic clk_i,
    input logic rst_ni,
    input idn_pkg::idn_ctl_t ctl_i,
    // Job context
    input logic start_i,
    input logic resume_i,  // output resumed after a pause: the next sector re-addresses
    input logic active_i,
    input logic [idn_chan_pkg::CH_AREA_W-1:0] area_i,
    input logic [1:0][idn_chan_pkg::CH_ROW_W-1:0] row_i,
    input logic two_plane_i,
    input logic fast_first_i,
    input logic [1:0] cut_i,
    // Timing predicates and receive credits
    input logic ok_ca_i,
    input logic ok_dout_i,
    input logic cr_avail_i,
    // Sector walker
    input logic wd_valid_i,
    input logic wd_plane_i,
    input logic wd_plane_first_i,  // first selected sector of its plane
    input logic wd_run_first_i,  // first sector of a contiguous run
    input logic [idn_chan_pkg::CH_COL_W-1:0] wd_col_i,
    output logic wd_ready_o,
    input logic wk_busy_i,
    // Beats of this cycle
    output logic done_o,
    output logic bound_o,  // between two sectors, a descriptor left or coming
    output logic beat_ca_o,
    output logic beat_cmd_o,
    output logic [7:0] ca_byte_o,
    output logic ccs_set_o,
    output logic issue_o,
    output logic [B-1:0] re_mask_o,
    output logic rx_first_o,
    output logic rx_last_o,
    output logic cut_o,
    // Discarded descriptor (cut plane) to the PHY adapter's drop queue
    output logic disc_o,
    input logic drop_ready_i
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam logic [CH_AREA_W-1:0] BEATS_A = CH_AREA_W'(B);

  typedef enum logic [1:0] {
    R_NEXT,
    R_CHG,
    R_DATA
  } rstate_e;

  rstate_e                 rst_q;
  logic    [          2:0] cc_q;  // column change beat
  logic                    cc_enh_q;  // column change enhanced (06h, with row)
  logic                    cc_plane_q;
  logic    [ CH_COL_W-1:0] cc_col_q;
  logic                    run_open_q;  // next sector opens a run (timing check applies)
  logic    [CH_AREA_W-1:0] rem_q;  // bytes left of the sector area being read
  logic                    dplane_q;  // plane of the sector area being read
  logic                    need_cc_q;  // resumed: the next sector needs a column change

  logic    [CH_AREA_W-1:0] rem_use;
  logic                    sec_start;
  logic                    r_to_next;
  logic                    r_to_chg;
  logic                    r_to_data;
  logic                    r_discard;
  logic    [          7:0] cc_byte;
  logic                    cc_last;
  logic                    cc_enh;  // this column change has the 06h form

  assign sec_start = (rem_q == '0);
  assign rem_use   = sec_start ? area_i : rem_q;

  always_comb begin
    for (int unsigned j = 0; j < B; j++) begin
      re_mask_o[j] = (rem_use > CH_AREA_W'(j));
    end
  end

  // No request is open and no column change beat is under way: between two sectors, before
  // the first beat of a column change, or after a column change before its sector's first
  // request (the change is then issued again after the resume, as after any pause). So the
  // only cycles of a data output without a boundary are the sector data and the column
  // change beats themselves, not their T_RHW and T_CCS waits.
  assign bound_o = ((rst_q == R_NEXT) || ((rst_q == R_CHG) && (cc_q == '0)) ||
                    ((rst_q == R_DATA) && sec_start)) && (wd_valid_i || wk_busy_i);

  assign rx_first_o = sec_start;
  assign rx_last_o = (rem_use <= BEATS_A);

  // A change paused before its first beat (need_cc_q still set in R_CHG) is issued after
  // the resume in the 06h form when the read has two planes: the die selects its plane again.
  assign cc_enh = cc_enh_q || (need_cc_q && two_plane_i);

  // Column change bytes: 06h col col row row row E0h, or 05h col col E0h.
  always_comb begin
    cc_last = cc_enh ? (cc_q == 3'd6) : (cc_q == 3'd3);
    unique case (cc_q)
      3'd0: cc_byte = ctl_i.opt[cc_enh?IDN_OPT_CHG_COL_EN : IDN_OPT_CHG_COL_1].code;
      3'd1: cc_byte = cc_col_q[7:0];
      3'd2: cc_byte = cc_col_q[15:8];
      3'd3: cc_byte = cc_enh ? row_i[cc_plane_q][7:0] : ctl_i.opt[IDN_OPT_CHG_COL_2].code;
      3'd4: cc_byte = row_i[cc_plane_q][15:8];
      3'd5: cc_byte = row_i[cc_plane_q][23:16];
      default: cc_byte = ctl_i.opt[IDN_OPT_CHG_COL_2].code;
    endcase
  end

  always_comb begin
    done_o     = 1'b0;
    beat_ca_o  = 1'b0;
    beat_cmd_o = 1'b0;
    ca_byte_o  = cc_byte;
    ccs_set_o  = 1'b0;
    issue_o    = 1'b0;
    cut_o      = 1'b0;
    r_to_next  = 1'b0;
    r_to_chg   = 1'b0;
    r_to_data  = 1'b0;
    r_discard  = 1'b0;
    if (active_i) begin
      unique case (rst_q)
        R_NEXT: begin
          if (wd_valid_i) begin
            if (cut_i[wd_plane_i]) begin
              r_discard = drop_ready_i;
            end else if (need_cc_q || (wd_run_first_i && !(wd_plane_first_i && fast_first_i))) begin
              r_to_chg = 1'b1;
            end else begin
              r_to_data = 1'b1;
            end
          end else if (!wk_busy_i) begin
            done_o = 1'b1;
          end
        end
        R_CHG: begin
          if (ok_ca_i) begin
            beat_ca_o  = 1'b1;
            beat_cmd_o = (cc_q == 3'd0) || cc_last;
            ccs_set_o  = cc_last;
            if (cc_last) r_to_data = 1'b1;
          end
        end
        default: begin  // R_DATA
          if (!sec_start && cut_i[dplane_q]) begin
            cut_o     = 1'b1;
            r_to_next = 1'b1;
          end else if (sec_start && (!wd_valid_i || cut_i[wd_plane_i] || need_cc_q ||
                                     (wd_run_first_i && !run_open_q))) begin
            r_to_next = 1'b1;
          end else if (cr_avail_i && (!run_open_q || ok_dout_i)) begin
            issue_o = 1'b1;
          end
        end
      endcase
    end
  end

  assign wd_ready_o = r_discard || (issue_o && sec_start);
  assign disc_o = active_i && (rst_q == R_NEXT) && wd_valid_i && cut_i[wd_plane_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_q      <= R_NEXT;
      cc_q       <= '0;
      run_open_q <= 1'b0;
      rem_q      <= '0;
      need_cc_q  <= 1'b0;
    end else if (start_i) begin
      rst_q      <= R_NEXT;
      cc_q       <= '0;
      run_open_q <= 1'b0;
      rem_q      <= '0;
      need_cc_q  <= 1'b0;
    end else begin
      // A pause before the first beat of a column change resumes with that change whole.
      if (resume_i) need_cc_q <= 1'b1;
      else if (r_to_chg || ccs_set_o) need_cc_q <= 1'b0;
      if (r_to_chg) begin
        rst_q <= R_CHG;
        cc_q  <= '0;
      end else if (r_to_data) begin
        rst_q      <= R_DATA;
        run_open_q <= 1'b1;
      end else if (r_to_next) begin
        rst_q <= R_NEXT;
      end else if ((rst_q == R_CHG) && beat_ca_o) begin
        cc_q <= cc_q + 3'd1;
      end
      if (issue_o) begin
        run_open_q <= 1'b0;
        rem_q      <= (rem_use <= BEATS_A) ? '0 : rem_use - BEATS_A;
      end else if (cut_o) begin
        rem_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_to_chg) begin
      cc_enh_q   <= (wd_plane_first_i || need_cc_q) && two_plane_i;
      cc_plane_q <= wd_plane_i;
      cc_col_q   <= wd_col_i;
    end
    if (issue_o && sec_start) begin
      dplane_q <= wd_plane_i;
    end
  end

`ifndef SYNTHESIS
  a_wd_taken_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_ready_o |-> wd_valid_i);
  a_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(beat_ca_o && issue_o));
  a_resume_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume_i |-> !active_i && bound_o);
  a_disc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disc_o && !drop_ready_i |=> disc_o);
`endif

endmodule
