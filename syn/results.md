# Synthesis and timing results

Rows written by make synth (syn/synth.sh), per run: synthesis (stock OpenROAD flow, Yosys
with the slang frontend) and OpenSTA setup timing at the slow corner (WC) of the netlist
with syn/idn.sdc, clk_core 2,500 ps and clk_host 2,000 ps. Area in square micrometers,
macros included; WNS in ps; depth: cells on the worst path; synthesis: flow run time and
Yosys peak memory on a machine shared with other runs. The boot top and the datacenter lane
are hierarchical netlists (cells counted over the whole design). RTL: this version, except
dc_buf, dc_chien and dc_lane, run on the RTL at the start of this version's work (their
unit files have not changed since; the shared package has, by one result encoding). A run
marked "did not finish" was stopped; nothing is known of its timing.

| run | top | cells | macros | area | WNS | worst path start -> end | depth | synthesis |
|-----|-----|------:|-------:|-----:|----:|-------------------------|------:|----------:|
| boot | idn_top_boot | 443534 | 21 | 62528.406120 | 283.5 | u_top.u_top.u_sched/g_die[3].u_die/ent_q[328]$_DFF_PN0_ -> u_top.u_top.u_sched/g_die[3].u_die/res_e0_q[3]$_DFFE_PN0P_ | 56 | 55 min, 1.4 GB |
| dc_regs | idn_regs | 14859 | 0 | 1982.530080 | 933.7 | cpl_ev_valid_i -> u_irq.cmd_cnt_o[63]$_DFFE_PN0P_ | 11 | 4 min, 0.3 GB |
| dc_apb_bridge | idn_apb_bridge | 1048 | 0 | 180.544140 | 1198.6 | state_q[3]$_DFF_PN0_ -> apb_rsp_o[13] | 3 | 1 min, 0.3 GB |
| dc_axi_master | idn_syn_axi_master | 32132 | 0 | 4581.021420 | 510.9 | axi_rsp_i[521] -> rd_req_ready_o[1] | 13 | 4 min, 0.4 GB |
| dc_axi_bridge | idn_syn_axi_bridge | 95104 | 0 | 13987.454220 | 954.7 | m_axi_rsp_i[530] -> u_unit.u_w.g_ram.u_ram.rd_data_o[100]$_DFFE_PP_ | 11 | 7 min, 0.5 GB |
| dc_fe | idn_syn_fe | 43337 | 30 | 11827.498680 | 94.9 | ring_regs_i[167] -> cpl_req_ready_o | 19 | 4 min, 0.4 GB |
| dc_dma | idn_syn_dma | 51275 | 0 | 7117.168680 | 830.4 | u_unit.u_dlv.u_iss.cur_o[0]$_DFFE_PP_ -> sgl_tag_o[2] | 17 | 4 min, 0.4 GB |
| dc_sched | idn_sched | did not finish: the hierarchical run on this RTL had not finished at the end of the work (80 min, in the flow's ABC mapping, module by module); on the previous RTL (same settings): 860005 cells, 8 macros, area 102226.442180, WNS -1011.6, g_die[7].u_die/ent_q[827]$_DFF_PN0_ -> g_die[31].u_die/u_cam/dep_o[38]$_DFF_PN0_, 78 cells, 100 min, 2.6 GB | | | | | | |
| dc_rec | idn_rec | 13765 | 8 | 4003.839860 | 712.1 | sec_res_valid_i -> dma_ev_ready_o | 7 | 3 min, 0.3 GB |
| dc_chan | idn_syn_chan | 53994 | 0 | 7621.972020 | 577.4 | ctl_i[810] -> u_unit.u_seq.rel_q[6]$_DFF_PN0_ | 26 | 4 min, 0.4 GB |
| dc_buf | idn_syn_buf | 176782 | 480 | 186618.693660 | 247.2 | req_i[3700] -> req_ready_o[13] | 14 | 50 min, 0.8 GB |
| dc_kes | idn_syn_kes | 121662 | 0 | 15205.234140 | 1374.9 | u_unit.hp_q$_DFFE_PN0P_ -> u_unit.acc_b_q[10]$_SDFFE_PP0P_ | 23 | 16 min, 0.6 GB |
| dc_chien | idn_syn_chien | 157794 | 0 | 24786.845640 | 1054.3 | u_unit.nblk_q[0]$_DFFE_PP_ -> loc_ready_o | 12 | 114 min, 1.3 GB |
| dc_corr | idn_syn_corr | 134162 | 36 | 26800.213860 | 453.4 | kill_i[88] -> u_unit.g_fold[2].u_q.u_wq.g_ram.rd_ptr_q[1]$_DFFE_PN0P_ | 20 | 7 min, 0.6 GB |
| dc_lane | idn_syn_lane | 209574 | 0 | 30765.870360 | 1089.0 | syn_ready_i -> u_unit/u_enc/_7180_ | 19 | 55 min, 0.8 GB |
