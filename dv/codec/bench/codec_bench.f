+incdir+dv/ref
+incdir+dv/codec/bench
dv/ref/idn_ref_pkg.sv
dv/codec/bench/idn_codec_tb_types_pkg.sv
dv/codec/bench/idn_codec_if.sv
dv/codec/bench/idn_codec_tb_pkg.sv
dv/codec/bench/tb_idn_codec.sv
