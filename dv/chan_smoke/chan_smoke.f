dv/chan_smoke/tb_chan_smoke_die.sv
dv/chan_smoke/tb_chan_smoke.sv
