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
//   the next in c + d need d >= T).
// Handshakes: none (flags in, predicates out, combinational from registers and rx_busy_i).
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
  logic [TW-1:0] twb_lat_q;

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
  assign rhw_ok = !rhw_pend_q || (!rx_busy_eff && (since_rx_q >= t_rhw));
  assign ok_ca_o = (since_we_q >= t_ca) && (since_ce_q >= t_cs) && rhw_ok;
  assign ok_din_o = (since_ca_q >= t_adl) && (!ccs_pend_q || (since_ca_q >= t_ccs)) &&
      (since_we_q >= t_ca) && (since_ce_q >= t_cs) && rhw_ok;
  assign ok_dout_o = (since_ca_q >= t_whr) && (!ccs_pend_q || (since_ca_q >= t_ccs)) &&
      (since_ce_q >= t_cs) && (!xfer_i || (since_start_q >= t_rr));
  assign ok_ce_off_o = !rx_busy_eff && (since_beat_q >= t_ch);
  assign ok_twb_o = (since_we_q >= twb_lat_q);

  function automatic logic [TW-1:0] sat_inc(logic [TW-1:0] v);
    return (v == TSAT) ? v : v + TW'(1);
  endfunction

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
      twb_lat_q     <= '0;
    end else begin
      since_we_q    <= any_we ? TW'(1) : sat_inc(since_we_q);
      since_ca_q    <= beat_ca_i ? TW'(1) : sat_inc(since_ca_q);
      since_beat_q  <= bus_beat ? TW'(1) : sat_inc(since_beat_q);
      since_ce_q    <= ce_on_i ? '0 : sat_inc(since_ce_q);
      since_rx_q    <= rx_busy_eff ? '0 : sat_inc(since_rx_q);
      since_start_q <= accept_i ? '0 : sat_inc(since_start_q);
      if (beat_re_i) rhw_pend_q <= 1'b1;
      else if (any_we) rhw_pend_q <= 1'b0;
      if (ccs_set_i) ccs_pend_q <= 1'b1;
      else if (beat_re_i || beat_din_i) ccs_pend_q <= 1'b0;
      re_q1 <= beat_re_i;
      twb_lat_q <= ({1'b0, ctl_i.tim[IDN_TIM_WB]} + (TW + 1)'(CH_RB_LAT) > (TW + 1)'(TSAT)) ?
          TSAT : ctl_i.tim[IDN_TIM_WB] + TW'(CH_RB_LAT);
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
