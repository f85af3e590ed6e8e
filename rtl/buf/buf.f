rtl/buf/idn_buf_banks.sv
rtl/buf/idn_buf_alloc.sv
rtl/buf/idn_buf.sv
