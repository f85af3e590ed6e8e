+incdir+dv/sched
dv/sched/idn_sched_if.sv
dv/sched/idn_sched_tb_pkg.sv
dv/sched/tb_idn_sched.sv
