rtl/tmc_pkg.sv
rtl/tmc_timing_pkg.sv
rtl/tmc_timing_table.sv
rtl/tmc_timing_timer.sv
rtl/tmc_timing_bank_act.sv
rtl/tmc_timing_bank_pre.sv
rtl/tmc_timing_bank_column.sv
rtl/tmc_timing_control.sv
rtl/tmc_timing.sv
rtl/tmc_sched_corr_table.sv
rtl/tmc_sched_corr.sv
rtl/tmc_sched_soon.sv
rtl/tmc_phy_if_wdata.sv
rtl/tmc_phy_if_rdata.sv
rtl/tmc_phy_if.sv
dv/unit/timing/tb_timing_engine.sv
dv/unit/timing/tb_timing_phy_if.sv
dv/unit/timing/tb_timing.sv
