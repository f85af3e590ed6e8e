rtl/phy/idn_chan_pkg.sv
rtl/phy/idn_phy_scr.sv
rtl/phy/idn_phy_rx.sv
rtl/phy/idn_phy_tx.sv
rtl/phy/idn_phy.sv
