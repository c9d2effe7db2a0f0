[options]
mode prove
depth 4

[engines]
abc pdr

[script]
read_slang tmc_pkg.sv tmc_addr_map.sv tmc_ras_scrub.sv tmc_ras_scrub_mutant.sv equiv_scrub.sv --top equiv_scrub -D SYNTHESIS
prep -top equiv_scrub

[files]
rtl/tmc_pkg.sv
rtl/tmc_addr_map.sv
rtl/tmc_ras_scrub.sv
dv/unit/ras/equiv_scrub.sv
mutant/tmc_ras_scrub_mutant.sv
