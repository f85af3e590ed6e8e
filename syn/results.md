# Synthesis and timing results

Rows written by make synth (syn/synth.sh), per run: synthesis (stock
OpenROAD flow, Yosys with the slang frontend) and OpenSTA setup timing at the slow corner
(WC) of the netlist with syn/idn.sdc, clk_core 2,500 ps and clk_host 2,000 ps. Area in
square micrometers, macros included; WNS in ps; depth: cells on the worst path;
synthesis: flow run time and Yosys peak memory on the shared machine. Runs marked
"did not finish" were stopped at the end of the session; nothing is known of their timing.

| run | top | cells | macros | area | WNS | worst path start -> end | depth | synthesis |
|-----|-----|------:|-------:|-----:|----:|-------------------------|------:|----------:|
| boot | idn_top_boot | did not finish: stopped at 07:40 UTC after 131 min, 107 of them in the flow's ABC mapping | | | | | | |
| dc_regs | idn_regs | 14780 | 0 | 1973.927880 | 886.6 | cpl_ev_i[1] -> cmd_cnt_q[125]$_DFFE_PN0P_ | 12 | 4 min, 0.3 GB |
| dc_apb_bridge | idn_apb_bridge | 1048 | 0 | 180.544140 | 1198.6 | state_q[3]$_DFF_PN0_ -> apb_rsp_o[13] | 3 | 1 min, 0.3 GB |
| dc_axi_master | idn_syn_axi_master | 32172 | 0 | 4583.791620 | 473.6 | axi_rsp_i[531] -> axi_req_o[75] | 13 | 5 min, 0.4 GB |
| dc_axi_bridge | idn_syn_axi_bridge | 104025 | 0 | 14147.892540 | 982.0 | u_unit.u_w.rd_bin_q[0]$_DFF_PN0_ -> m_axi_req_o[110] | 9 | 9 min, 0.5 GB |
| dc_fe | idn_syn_fe | 43796 | 30 | 11826.536400 | 125.7 | ring_regs_i[18] -> cpl_req_ready_o | 21 | 11 min, 0.4 GB |
| dc_dma | idn_syn_dma | 49151 | 0 | 6840.469440 | 825.5 | prog_fetch_i[61] -> u_unit.u_prog.p_total_q[16]$_DFFE_PP_ | 23 | 8 min, 0.4 GB |
| dc_sched | idn_sched | did not finish: stopped at 07:18 UTC after 67 min, still in Yosys coarse synthesis | | | | | | |
| dc_rec | idn_rec | 9780 | 8 | 3558.814520 | 687.3 | ev_i[66] -> ev_ready_o | 8 | 2 min, 0.3 GB |
| dc_chan | idn_syn_chan | 51722 | 0 | 7310.659860 | 575.0 | ctl_i[794] -> u_unit.u_seq.u_walk.col_q[15]$_SDFFE_PP0P_ | 28 | 7 min, 0.4 GB |
| dc_buf | idn_syn_buf | did not finish: stopped at 07:40 UTC after 12 min, in the flow's ABC mapping | | | | | | |
| dc_kes | idn_syn_kes | 117872 | 0 | 14713.013340 | 1313.7 | u_unit.hp_q$_DFFE_PN0P_ -> u_unit.acc_b_q[6]$_SDFFE_PP0P_ | 22 | 42 min, 0.5 GB |
| dc_chien | idn_syn_chien | did not finish: stopped at 07:40 UTC after 15 min, in the flow's ABC mapping | | | | | | |
| dc_corr | idn_syn_corr | 105956 | 0 | 14959.021680 | 674.2 | done_valid_i[1] -> done_ready_o[1] | 7 | 55 min, 0.5 GB |
| dc_lane | idn_syn_lane | did not finish: stopped at 07:40 UTC after 68 min, in the flow's ABC mapping | | | | | | |
