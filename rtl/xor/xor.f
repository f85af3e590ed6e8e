rtl/xor/idn_xor_ctx.sv
rtl/xor/idn_xor_sweep.sv
rtl/xor/idn_xor.sv
rtl/xor/idn_xor_rdo.sv
rtl/xor/idn_xor_share.sv
rtl/xor/idn_xor_rdsel.sv
