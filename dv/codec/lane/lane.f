+incdir+dv/codec/lane
dv/codec/lane/lane_if.sv
dv/codec/lane/lane_tb_pkg.sv
dv/codec/lane/tb_idn_lane.sv
