rtl/tmc_pkg.sv
rtl/tmc_addr_map.sv
rtl/tmc_ras_log.sv
rtl/tmc_ras_scrub.sv
rtl/tmc_ras.sv
dv/unit/ras/tb_ras.sv
