rtl/tmc_pkg.sv
rtl/tmc_sched_pkg.sv
rtl/tmc_timing_pkg.sv
rtl/tmc_age_matrix.sv
rtl/tmc_sched_entry_avoid.sv
rtl/tmc_sched_rq.sv
rtl/tmc_sched_rq_pick.sv
rtl/tmc_sched_wq.sv
rtl/tmc_sched_corr_table.sv
rtl/tmc_sched_corr.sv
rtl/tmc_sched_soon.sv
rtl/tmc_sched_issue.sv
rtl/tmc_sched.sv
rtl/tmc_ram_1r1w.sv
rtl/tmc_wbuf.sv
rtl/tmc_timing_table.sv
rtl/tmc_timing_timer.sv
rtl/tmc_timing_bank_act.sv
rtl/tmc_timing_bank_pre.sv
rtl/tmc_timing_bank_column.sv
rtl/tmc_timing_control.sv
rtl/tmc_timing.sv
dv/unit/sched/tb_sched_timing.sv
dv/unit/sched/tb_sched.sv
