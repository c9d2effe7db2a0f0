rtl/tmc_pkg.sv
rtl/tmc_prac_abo.sv
rtl/tmc_prac_cadence.sv
rtl/tmc_prac_raa.sv
rtl/tmc_prac_throttle.sv
rtl/tmc_prac.sv
dv/unit/prac/tb_prac.sv
