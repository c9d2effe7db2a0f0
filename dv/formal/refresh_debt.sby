# Refresh debt of tmc_refresh stays within its limits and no tREFI tick is lost,
# bounded model check from reset to a depth of 96 cycles (tREFI 320 to 400 CK)
[options]
mode bmc
depth 96

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define tmc_pkg.sv tmc_maint_arb.sv tmc_refresh.sv refresh_debt_env.sv --top refresh_debt_env
prep -top refresh_debt_env

[files]
../../rtl/tmc_pkg.sv
../../rtl/tmc_maint_arb.sv
../../rtl/tmc_refresh.sv
refresh_debt_env.sv
