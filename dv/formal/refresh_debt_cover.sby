# Reachability of the refresh proof's cases in its own environment: a postponement limit of 2
# reached at the doubled rate, an RFMab of the ABO class ahead of an urgent REFab, an urgent
# REFab at the doubled rate, and a pull-in limit of 1 reached. Bounded cover, depth 48.
[options]
mode cover
depth 48

[engines]
smtbmc yices

[script]
# The power unit is read first with SYNTHESIS defined, which leaves out its assertions: they
# use implications, which this front end does not take.
read_slang tmc_pkg.sv tmc_init_seq_power.sv --top tmc_init_seq_power
read_slang --no-synthesis-define -D COVER tmc_pkg.sv tmc_maint_arb.sv tmc_refresh.sv refresh_debt_env.sv --top refresh_debt_env
prep -top refresh_debt_env

[files]
../../rtl/tmc_pkg.sv
../../rtl/tmc_maint_arb.sv
../../rtl/tmc_refresh.sv
../../rtl/tmc_init_seq_power.sv
refresh_debt_env.sv
