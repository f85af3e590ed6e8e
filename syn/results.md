# Synthesis and timing results

Rows written by make synth (syn/synth.sh), per run: synthesis (stock OpenROAD flow, Yosys
with the slang frontend) and OpenSTA setup timing at the slow corner (WC) of the netlist
with syn/idn.sdc, clk_core 2,500 ps and clk_host 2,000 ps. Area in square micrometers,
macros included; WNS in ps; depth: cells on the worst path; synthesis: flow run time and
Yosys peak memory on a machine shared with other runs. The boot top, the datacenter lane
and the datacenter scheduler are hierarchical netlists (cells counted over the whole
design). RTL: boot, dc_chan, dc_rec, dc_dma and dc_lane were run on this version; dc_regs,
dc_apb_bridge, dc_axi_master, dc_axi_bridge, dc_fe, dc_kes and dc_corr on the previous
version, whose files of those units are the same; dc_buf and dc_chien on the version before
that (their unit files are unchanged since; the shared package changed by one result
encoding). A run marked "did not finish" was stopped; nothing is known of its timing.

| run | top | cells | macros | area | WNS | worst path start -> end | depth | synthesis |
|-----|-----|------:|-------:|-----:|----:|-------------------------|------:|----------:|
| boot | idn_top_boot | 453776 | 21 | 63900.252900 | 331.1 | u_top.u_top.u_sched/g_die[3].u_die/ent_q[162]$_DFF_PN0_ -> u_top.u_top.u_sched/g_die[1].u_die/res_e0_q[3]$_DFFE_PN0P_ | 58 | 17 min, 1.5 GB |
| dc_regs | idn_regs | 14859 | 0 | 1982.530080 | 933.7 | cpl_ev_valid_i -> u_irq.cmd_cnt_o[63]$_DFFE_PN0P_ | 11 | 4 min, 0.3 GB |
| dc_apb_bridge | idn_apb_bridge | 1048 | 0 | 180.544140 | 1198.6 | state_q[3]$_DFF_PN0_ -> apb_rsp_o[13] | 3 | 1 min, 0.3 GB |
| dc_axi_master | idn_syn_axi_master | 32132 | 0 | 4581.021420 | 510.9 | axi_rsp_i[521] -> rd_req_ready_o[1] | 13 | 4 min, 0.4 GB |
| dc_axi_bridge | idn_syn_axi_bridge | 95104 | 0 | 13987.454220 | 954.7 | m_axi_rsp_i[530] -> u_unit.u_w.g_ram.u_ram.rd_data_o[100]$_DFFE_PP_ | 11 | 7 min, 0.5 GB |
| dc_fe | idn_syn_fe | 43337 | 30 | 11827.498680 | 94.9 | ring_regs_i[167] -> cpl_req_ready_o | 19 | 4 min, 0.4 GB |
| dc_dma | idn_syn_dma | 51206 | 0 | 7110.345240 | 825.6 | prog_fetch_i[61] -> u_unit.u_prog.p_total_q[4]$_DFFE_PP_ | 23 | 3 min, 0.4 GB |
| dc_sched | idn_sched | did not finish: the hierarchical run on this version's scheduler timing change (registered take pulses; before the retry queues and the sequencer room rule) stopped unfinished after at least 79 minutes in the flow's ABC mapping, module by module (63 of about 170 modules mapped), on a machine shared with other runs; on the previous RTL (same settings): 860005 cells, 8 macros, area 102226.442180, WNS -1011.6, g_die[7].u_die/ent_q[827]$_DFF_PN0_ -> g_die[31].u_die/u_cam/dep_o[38]$_DFF_PN0_, 78 cells, 100 min, 2.6 GB | | | | | | |
| dc_rec | idn_rec | 17320 | 8 | 4461.170720 | 706.7 | ev_i[71] -> dma_ev_ready_o | 9 | 2 min, 0.3 GB |
| dc_chan | idn_syn_chan | 56809 | 0 | 7992.406080 | 484.0 | ctl_i[810] -> u_unit.u_phy.phy_req_o[11]$_SDFFCE_PN0P_ | 30 | 4 min, 0.4 GB |
| dc_buf | idn_syn_buf | 176782 | 480 | 186618.693660 | 247.2 | req_i[3700] -> req_ready_o[13] | 14 | 50 min, 0.8 GB |
| dc_kes | idn_syn_kes | 121662 | 0 | 15205.234140 | 1374.9 | u_unit.hp_q$_DFFE_PN0P_ -> u_unit.acc_b_q[10]$_SDFFE_PP0P_ | 23 | 16 min, 0.6 GB |
| dc_chien | idn_syn_chien | 157794 | 0 | 24786.845640 | 1054.3 | u_unit.nblk_q[0]$_DFFE_PP_ -> loc_ready_o | 12 | 114 min, 1.3 GB |
| dc_corr | idn_syn_corr | 134162 | 36 | 26800.213860 | 453.4 | kill_i[88] -> u_unit.g_fold[2].u_q.u_wq.g_ram.rd_ptr_q[1]$_DFFE_PN0P_ | 20 | 7 min, 0.6 GB |
| dc_lane | idn_syn_lane | 209166 | 0 | 30653.721000 | 961.0 | syn_ready_i -> u_unit/u_rd/u_word_fifo/g_flop.mem_q[2][453]$_DFFE_PP_ | 22 | 12 min, 0.8 GB |
