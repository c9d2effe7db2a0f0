# Bounded run of the refresh debt proof for CI: the environment and assertions of
# refresh_debt.sby with tREFI up to 400 CK, postpone_max up to 2 and pullin_max up to 1,
# checked from reset to the depth below. The depth and its reason are in the Verification
# document.
[options]
mode bmc
depth 80

[engines]
abc bmc3

[script]
# The power unit is read first with SYNTHESIS defined, which leaves out its assertions: they
# use implications, which this front end does not take.
read_slang tmc_pkg.sv tmc_init_seq_power.sv --top tmc_init_seq_power
read_slang --no-synthesis-define -G REFI_MAX=400 -G POSTPONE_FIELD_MAX=2 -G PULLIN_FIELD_MAX=1 tmc_pkg.sv tmc_maint_arb.sv tmc_refresh.sv refresh_debt_env.sv --top refresh_debt_env
prep -top refresh_debt_env

[files]
../../rtl/tmc_pkg.sv
../../rtl/tmc_maint_arb.sv
../../rtl/tmc_refresh.sv
../../rtl/tmc_init_seq_power.sv
refresh_debt_env.sv
