rtl/common/idn_pkg.sv
