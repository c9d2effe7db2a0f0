rtl/tmc_pkg.sv
rtl/tmc_maint_arb.sv
rtl/tmc_refresh.sv
dv/unit/refresh/tb_refresh.sv
