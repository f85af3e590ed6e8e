rtl/seq/idn_seq_walk.sv
rtl/seq/idn_seq_die.sv
rtl/seq/idn_seq_step.sv
rtl/seq/idn_seq_tim.sv
rtl/seq/idn_seq_runs.sv
rtl/seq/idn_seq_bus.sv
rtl/seq/idn_seq.sv
rtl/seq/idn_chan.sv
