rtl/seq/idn_seq_walk.sv
rtl/seq/idn_seq_die.sv
rtl/seq/idn_seq_step.sv
rtl/seq/idn_seq_tim.sv
rtl/seq/idn_seq_runs.sv
rtl/seq/idn_seq_beat.sv
rtl/seq/idn_seq_bus.sv
rtl/seq/idn_seq_arb.sv
rtl/seq/idn_seq_rst.sv
rtl/seq/idn_seq_free.sv
rtl/seq/idn_seq.sv
rtl/seq/idn_chan.sv
