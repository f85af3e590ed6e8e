# Synthesis and timing results

Rows written by make synth (syn/synth.sh), per run: synthesis (stock OpenROAD flow, Yosys
with the slang frontend) and OpenSTA setup timing at the slow corner (WC) of the netlist
with syn/idn.sdc, clk_core 2,500 ps and clk_host 2,000 ps. Area in square micrometers,
macros included; WNS in ps; depth: cells on the worst path; synthesis: flow run time and
Yosys peak memory on a machine shared with other runs. The boot top, the datacenter lane and
the datacenter scheduler are hierarchical netlists (cells counted over the whole design).
RTL: boot and dc_chan were run on this version (the sequencer changed); dc_sched and dc_fe
on the previous version (the scheduler's reservation unit and the front end's die credits
changed then); the other rows on earlier versions (dc_buf and dc_lane from their corrected
unit tops), whose logic of those units is this version's. Every row meets its clock. The
machine ran simulations and layouts beside these runs, so the synthesis times are long.

| run | top | cells | macros | area | WNS | worst path start -> end | depth | synthesis |
|-----|-----|------:|-------:|-----:|----:|-------------------------|------:|----------:|
| boot | idn_top_boot | 483453 | 41 | 72720.934800 | 346.9 | u_top.u_top/u_sched/g_die[0].u_die/u_ent/ent_o[95]$_DFF_PN0_ -> u_top.u_top/u_sched/g_die[0].u_die/cand_o[155]$_DFFE_PP_ | 55 | 11 min, 1.9 GB |
| dc_regs | idn_regs | 17445 | 0 | 2314.356300 | 841.0 | reg_req_i[39] -> cq_restart_q[3]$_DFF_PN0_ | 18 | 1 min, 0.3 GB |
| dc_apb_bridge | idn_apb_bridge | 1048 | 0 | 180.544140 | 1198.6 | state_q[3]$_DFF_PN0_ -> apb_rsp_o[13] | 3 | 1 min, 0.3 GB |
| dc_axi_master | idn_syn_axi_master | 32132 | 0 | 4581.021420 | 510.9 | axi_rsp_i[521] -> rd_req_ready_o[1] | 13 | 4 min, 0.4 GB |
| dc_axi_bridge | idn_syn_axi_bridge | 95104 | 0 | 13987.454220 | 954.7 | m_axi_rsp_i[530] -> u_unit.u_w.g_ram.u_ram.rd_data_o[100]$_DFFE_PP_ | 11 | 7 min, 0.5 GB |
| dc_fe | idn_syn_fe | 60919 | 30 | 14433.950700 | 52.9 | ring_regs_i[656] -> cpl_req_ready_o | 22 | 9 min, 0.5 GB |
| dc_dma | idn_syn_dma | 101448 | 21 | 17361.335700 | 653.1 | u_unit.u_dlv.u_iss.cur_o[1]$_DFFE_PP_ -> sgl_tag_o[0] | 20 | 6 min, 0.5 GB |
| dc_sched | idn_sched | 1000090 | 6 | 123536.603760 | 144.3 | op_ev_i[583] -> g_die[30].u_die/rel_o[5]$_DFFE_PP_ | 31 | 121 min, 3.9 GB |
| dc_rec | idn_rec | 20466 | 10 | 5401.343020 | 682.8 | ev_i[71] -> sec_res_ready_o | 9 | 14 min, 0.3 GB |
| dc_xor | idn_syn_xor | 46851 | 16 | 50023.324480 | 822.5 | cmd_i[2] -> cmd_ready_o | 6 | 7 min, 0.4 GB |
| dc_xor_rdo | idn_syn_xor_rdo | 4901 | 0 | 635.221440 | 861.1 | ro_valid_i -> ro_ready_o | 3 | 3 min, 0.3 GB |
| dc_chan | idn_syn_chan | 55753 | 0 | 7925.790060 | 547.9 | ctl_i[845] -> u_unit.u_seq.g_die[1].u_die.poll_q[4]$_DFFE_PN0P_ | 28 | 2 min, 0.5 GB |
| dc_buf | idn_syn_buf | 175614 | 480 | 186616.506660 | 244.2 | req_i[1049] -> req_ready_o[13] | 15 | 54 min, 0.8 GB |
| dc_kes | idn_syn_kes | 121662 | 0 | 15205.234140 | 1374.9 | u_unit.hp_q$_DFFE_PN0P_ -> u_unit.acc_b_q[10]$_SDFFE_PP0P_ | 23 | 16 min, 0.6 GB |
| dc_chien | idn_syn_chien | 157794 | 0 | 24786.845640 | 1054.3 | u_unit.nblk_q[0]$_DFFE_PP_ -> loc_ready_o | 12 | 114 min, 1.3 GB |
| dc_corr | idn_syn_corr | 134162 | 36 | 26800.213860 | 453.4 | kill_i[88] -> u_unit.g_fold[2].u_q.u_wq.g_ram.rd_ptr_q[1]$_DFFE_PN0P_ | 20 | 7 min, 0.6 GB |
| dc_lane | idn_syn_lane | 210344 | 0 | 30824.219520 | 978.0 | syn_ready_i -> u_unit/u_rd/u_word_fifo/g_flop.mem_q[1][492]$_DFFE_PP_ | 23 | 22 min, 0.8 GB |

Cells per unit of the hierarchical runs (make synth of the row's version: each kept module's
own cells times its instances, summed per unit instance, checked against the design's total;
[*] sums the instances of a generate loop; (top): the glue outside the units):

| run | unit | cells | area |
|-----|------|------:|-----:|
| boot | u_sched | 151630 | 18380 |
| boot | g_chan[*] | 87978 | 11603 |
| boot | u_codec | 67062 | 9415 |
| boot | u_fe | 49268 | 7831 |
| boot | u_dma | 35182 | 7474 |
| boot | u_axi_bridge | 21743 | 3007 |
| boot | u_axi_master | 21357 | 2987 |
| boot | u_regs | 15570 | 2144 |
| boot | u_rec | 14168 | 2459 |
| boot | u_buf | 6785 | 4324 |
| boot | u_xor | 5542 | 2168 |
| boot | u_xor_rdo | 5240 | 670 |
| boot | (top) | 1928 | 275 |
| dc_sched | g_die[*] | 846178 | 102870 |
| dc_sched | u_res | 52164 | 5273 |
| dc_sched | u_evq | 29131 | 3998 |
| dc_sched | u_rtq | 25635 | 4045 |
| dc_sched | u_share | 14638 | 1890 |
| dc_sched | u_cst | 13917 | 3021 |
| dc_sched | u_bld | 9720 | 1458 |
| dc_sched | u_pf | 5218 | 587 |
| dc_sched | (top) | 2867 | 309 |
| dc_sched | u_rel_arb | 622 | 78 |
