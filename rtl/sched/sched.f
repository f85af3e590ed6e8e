rtl/sched/idn_sched_pkg.sv
rtl/sched/idn_sched_retry.sv
rtl/sched/idn_sched_rtq.sv
rtl/sched/idn_sched_cam.sv
rtl/sched/idn_sched_sel.sv
rtl/sched/idn_sched_dst.sv
rtl/sched/idn_sched_ent.sv
rtl/sched/idn_sched_die.sv
rtl/sched/idn_sched_share.sv
rtl/sched/idn_sched_res.sv
rtl/sched/idn_sched_bld.sv
rtl/sched/idn_sched_evq.sv
rtl/sched/idn_sched_cst.sv
rtl/sched/idn_sched_pf.sv
rtl/sched/idn_sched.sv
