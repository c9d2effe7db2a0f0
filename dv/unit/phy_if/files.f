rtl/tmc_pkg.sv
rtl/tmc_phy_if_wdata.sv
rtl/tmc_phy_if_rdata.sv
rtl/tmc_phy_if.sv
dv/unit/phy_if/tb_phy_if.sv
