# ABO window of tmc_prac at one rank, two banks and a 100 CK window. Bounded proof, depth 36
# cycles: every Alert raised in the first 16 cycles after reset is followed to its deadline.
[options]
mode bmc
depth 36
multiclock off

[engines]
smtbmc yices

[script]
read_slang -f files.f --top prac_abo_wrap -D FORMAL
prep -top prac_abo_wrap

[files]
files.f
../../rtl/tmc_pkg.sv
../../rtl/tmc_prac_abo.sv
../../rtl/tmc_prac_cadence.sv
../../rtl/tmc_prac_raa.sv
../../rtl/tmc_prac_throttle.sv
../../rtl/tmc_prac.sv
prac_abo_wrap.sv
