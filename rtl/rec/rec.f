rtl/rec/idn_rec_pkg.sv
rtl/rec/idn_rec_upd.sv
rtl/rec/idn_rec.sv
