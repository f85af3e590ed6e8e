rtl/common/idn_pkg.sv
rtl/common/idn_ram_pkg.sv
rtl/common/idn_sync.sv
rtl/common/idn_rst_sync.sv
rtl/common/idn_pulse_sync.sv
rtl/common/idn_handshake_sync.sv
rtl/common/idn_ram_sp_macro.sv
rtl/common/idn_ram_tp_macro.sv
rtl/common/idn_ram_sp.sv
rtl/common/idn_ram_tp.sv
rtl/common/idn_ram_2clk.sv
rtl/common/idn_fifo.sv
rtl/common/idn_fifo_async.sv
rtl/common/idn_onehot_to_bin.sv
rtl/common/idn_popcount.sv
rtl/common/idn_lzc.sv
rtl/common/idn_rr_arb.sv
rtl/common/idn_wrr_arb.sv
rtl/common/idn_credit_cnt.sv
rtl/common/idn_clk_gate.sv
rtl/common/idn_secded_pkg.sv
rtl/common/idn_secded_enc.sv
rtl/common/idn_secded_dec.sv
