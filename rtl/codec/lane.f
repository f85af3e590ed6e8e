+incdir+rtl/codec/tables
rtl/codec/idn_lane_tab_pkg.sv
rtl/codec/idn_lane_sec.sv
rtl/codec/idn_lane_cascade.sv
rtl/codec/idn_lane_syn.sv
rtl/codec/idn_lane_rd.sv
rtl/codec/idn_lane_wr.sv
rtl/codec/idn_lane_enc.sv
rtl/codec/idn_lane.sv
