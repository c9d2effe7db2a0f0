tmc_pkg.sv
tmc_prac_abo.sv
tmc_prac_cadence.sv
tmc_prac_raa.sv
tmc_prac_throttle.sv
tmc_prac.sv
prac_abo_wrap.sv
