+incdir+dv/nand
dv/nand/idn_nand_pkg.sv
dv/nand/idn_phy_if.sv
