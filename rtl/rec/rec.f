rtl/rec/idn_rec.sv
