// idn_seq_tim: NAND timing counters of the channel sequencer's bus engine.
// Function: counts the cycles since the last write beat, command or address beat, any beat,
//   CE# low, the receive path going idle and the job start (16-bit saturating counters)
//   and compares them with the timing registers: T_CA before a command or address beat,
//   T_ADL and T_CA before the first data-in beat (and T_CCS after a change write column),
//   T_WHR, T_CCS (after a column change) and
//   T_RR (data output job) before a data-out request, T_CS after CE# low, T_RHW after a
//   data output before the next write beat, T_CH before CE# high, T_WB plus the R/B#
//   synchronizer latency before R/B# is trusted, T_FEAT after set features.
// Latency: the beat flags of a cycle count from the next cycle on (a beat in cycle c and
//   the next in c + d need d >= T). Each compare is registered from the counter's next value
//   (a timing register written takes effect one cycle later).
// Handshakes: none (flags in, predicates out: from registers and rx_busy_i).
module idn_seq_tim (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  idn_pkg::idn_ctl_t ctl_i,
    // Bus engine events of this cycle
    input  logic              accept_i,     // job accepted
    input  logic              ce_on_i,      // CE# goes low
    input  logic              xfer_i,       // the job is a data output job (T_RR applies)
    input  logic              beat_ca_i,    // command or address beat
    input  logic              beat_din_i,
    input  logic              beat_re_i,
    input  logic              ccs_set_i,    // column change confirm, change write column end
    // Receive path busy (PHY adapter): requested bytes not yet returned
    input  logic              rx_busy_i,
    // Timing predicates
    output logic              ok_ca_o,      // a command or address beat may go
    output logic              ok_din_o,     // the first data-in beat may go
    output logic              ok_dout_o,    // a data-out request may go
    output logic              ok_ce_off_o,  // CE# may go high
    output logic              ok_twb_o      // R/B# is trusted after the last write beat
);

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned TW = IDN_TIM_W;
  localparam logic [TW-1:0] TSAT = '1;

  logic [TW-1:0] since_we_q;  // any write beat
  logic [TW-1:0] since_ca_q;  // command or address beat
  logic [TW-1:0] since_beat_q;  // any beat
  logic [TW-1:0] since_ce_q;  // CE# low
  logic [TW-1:0] since_rx_q;  // every requested byte returned
  logic [TW-1:0] since_start_q;  // job accepted
  logic          rhw_pend_q;  // data output since the last write beat
  logic          ccs_pend_q;  // column change since the last data beat
  logic          re_q1;

  // Counter compares with the timing registers, registered from the counters' next values
  logic          ge_we_ca_q;  // since_we >= T_CA
  logic          ge_ce_cs_q;  // since_ce >= T_CS
  logic          ge_rx_rhw_q;  // since_rx >= T_RHW
  logic          ge_ca_adl_q;  // since_ca >= T_ADL
  logic          ge_ca_ccs_q;  // since_ca >= T_CCS
  logic          ge_ca_whr_q;  // since_ca >= T_WHR
  logic          ge_start_rr_q;  // since_start >= T_RR
  logic          ge_beat_ch_q;  // since_beat >= T_CH
  logic          ge_we_twb_q;  // since_we >= T_WB plus the R/B# synchronizer latency
  logic [TW-1:0] since_we_d;
  logic [TW-1:0] since_ca_d;
  logic [TW-1:0] since_beat_d;
  logic [TW-1:0] since_ce_d;
  logic [TW-1:0] since_rx_d;
  logic [TW-1:0] since_start_d;
  logic [TW-1:0] twb_lat_d;

  logic          any_we;
  logic          bus_beat;
  logic          rx_busy_eff;
  logic          rhw_ok;

  logic [TW-1:0] t_ca, t_adl, t_whr, t_rhw, t_ccs, t_rr, t_cs, t_ch;
  assign t_ca = ctl_i.tim[IDN_TIM_CA];
  assign t_adl = ctl_i.tim[IDN_TIM_ADL];
  assign t_whr = ctl_i.tim[IDN_TIM_WHR];
  assign t_rhw = ctl_i.tim[IDN_TIM_RHW];
  assign t_ccs = ctl_i.tim[IDN_TIM_CCS];
  assign t_rr = ctl_i.tim[IDN_TIM_RR];
  assign t_cs = ctl_i.tim[IDN_TIM_CS];
  assign t_ch = ctl_i.tim[IDN_TIM_CH];

  assign any_we = beat_ca_i || beat_din_i;
  assign bus_beat = any_we || beat_re_i;

  // A request issued in the last cycle is not yet visible in the PHY adapter's busy flag.
  assign rx_busy_eff = rx_busy_i || re_q1;
  assign rhw_ok = !rhw_pend_q || (!rx_busy_eff && ge_rx_rhw_q);
  assign ok_ca_o = ge_we_ca_q && ge_ce_cs_q && rhw_ok;
  assign ok_din_o = ge_ca_adl_q && (!ccs_pend_q || ge_ca_ccs_q) && ge_we_ca_q && ge_ce_cs_q &&
      rhw_ok;
  assign ok_dout_o = ge_ca_whr_q && (!ccs_pend_q || ge_ca_ccs_q) && ge_ce_cs_q &&
      (!xfer_i || ge_start_rr_q);
  assign ok_ce_off_o = !rx_busy_eff && ge_beat_ch_q;
  assign ok_twb_o = ge_we_twb_q;

  function automatic logic [TW-1:0] sat_inc(logic [TW-1:0] v);
    return (v == TSAT) ? v : v + TW'(1);
  endfunction

  // Next counter values
  always_comb begin
    since_we_d = any_we ? TW'(1) : sat_inc(since_we_q);
    since_ca_d = beat_ca_i ? TW'(1) : sat_inc(since_ca_q);
    since_beat_d = bus_beat ? TW'(1) : sat_inc(since_beat_q);
    since_ce_d = ce_on_i ? '0 : sat_inc(since_ce_q);
    since_rx_d = rx_busy_eff ? '0 : sat_inc(since_rx_q);
    since_start_d = accept_i ? '0 : sat_inc(since_start_q);
    twb_lat_d     = ({1'b0, ctl_i.tim[IDN_TIM_WB]} + (TW + 1)'(CH_RB_LAT) > (TW + 1)'(TSAT)) ?
        TSAT : ctl_i.tim[IDN_TIM_WB] + TW'(CH_RB_LAT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_we_q    <= TSAT;
      since_ca_q    <= TSAT;
      since_beat_q  <= TSAT;
      since_ce_q    <= '0;
      since_rx_q    <= TSAT;
      since_start_q <= '0;
      rhw_pend_q    <= 1'b0;
      ccs_pend_q    <= 1'b0;
      re_q1         <= 1'b0;
    end else begin
      since_we_q    <= since_we_d;
      since_ca_q    <= since_ca_d;
      since_beat_q  <= since_beat_d;
      since_ce_q    <= since_ce_d;
      since_rx_q    <= since_rx_d;
      since_start_q <= since_start_d;
      if (beat_re_i) rhw_pend_q <= 1'b1;
      else if (any_we) rhw_pend_q <= 1'b0;
      if (ccs_set_i) ccs_pend_q <= 1'b1;
      else if (beat_re_i || beat_din_i) ccs_pend_q <= 1'b0;
      re_q1 <= beat_re_i;
    end
  end

  // The compares. Out of reset the saturated counters meet every timing; the counters reset
  // to zero (CE# low, job start) meet none until their first count (no job runs in the cycle
  // after the reset release).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ge_we_ca_q    <= 1'b1;
      ge_ce_cs_q    <= 1'b0;
      ge_rx_rhw_q   <= 1'b1;
      ge_ca_adl_q   <= 1'b1;
      ge_ca_ccs_q   <= 1'b1;
      ge_ca_whr_q   <= 1'b1;
      ge_start_rr_q <= 1'b0;
      ge_beat_ch_q  <= 1'b1;
      ge_we_twb_q   <= 1'b1;
    end else begin
      ge_we_ca_q    <= since_we_d >= t_ca;
      ge_ce_cs_q    <= since_ce_d >= t_cs;
      ge_rx_rhw_q   <= since_rx_d >= t_rhw;
      ge_ca_adl_q   <= since_ca_d >= t_adl;
      ge_ca_ccs_q   <= since_ca_d >= t_ccs;
      ge_ca_whr_q   <= since_ca_d >= t_whr;
      ge_start_rr_q <= since_start_d >= t_rr;
      ge_beat_ch_q  <= since_beat_d >= t_ch;
      ge_we_twb_q   <= since_we_d >= twb_lat_d;
    end
  end

`ifndef SYNTHESIS
  a_one_beat_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {beat_ca_i, beat_din_i, beat_re_i}
  ));
  a_ccs_with_ca :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ccs_set_i |-> beat_ca_i);
`endif

endmodule
