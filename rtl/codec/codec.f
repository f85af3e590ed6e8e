rtl/codec/idn_codec_pkg.sv
-f rtl/codec/lane.f
rtl/codec/tables/idn_chien_tab_m14_p64_s1024_t72.sv
rtl/codec/tables/idn_chien_tab_m13_p16_s512_t8.sv
rtl/codec/tables/idn_chien_tab_m15_p64_s2048_t72.sv
rtl/codec/idn_gf_mul.sv
rtl/codec/idn_kes.sv
rtl/codec/idn_kes_pool.sv
rtl/codec/idn_chien.sv
rtl/codec/idn_corr_fold.sv
rtl/codec/idn_corr_q.sv
rtl/codec/idn_corr_rmw.sv
rtl/codec/idn_corr.sv
rtl/codec/idn_codec_slots.sv
rtl/codec/idn_codec_disp.sv
rtl/codec/idn_codec_res.sv
rtl/codec/idn_codec.sv
