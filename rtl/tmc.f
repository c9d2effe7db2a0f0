rtl/tmc_pkg.sv
rtl/tmc_reg_pkg.sv
rtl/tmc_frontend_pkg.sv
rtl/tmc_rob_pkg.sv
rtl/tmc_sched_pkg.sv
rtl/tmc_timing_pkg.sv
rtl/tmc_ecc_pkg.sv
rtl/tmc_sync.sv
rtl/tmc_fifo.sv
rtl/tmc_ram_1r1w.sv
rtl/tmc_age_matrix.sv
rtl/tmc_regs_map.sv
rtl/tmc_regs.sv
rtl/tmc_addr_map.sv
rtl/tmc_axi_port_lookup.sv
rtl/tmc_axi_port_stage.sv
rtl/tmc_axi_port_rd.sv
rtl/tmc_axi_port_wr.sv
rtl/tmc_axi_port.sv
rtl/tmc_host_arb.sv
rtl/tmc_rob_bank.sv
rtl/tmc_rob_beat.sv
rtl/tmc_rob_fetch.sv
rtl/tmc_rob.sv
rtl/tmc_timing_timer.sv
rtl/tmc_timing_table.sv
rtl/tmc_timing_bank_act.sv
rtl/tmc_timing_bank_pre.sv
rtl/tmc_timing_bank_column.sv
rtl/tmc_timing_control.sv
rtl/tmc_timing.sv
rtl/tmc_wbuf.sv
rtl/tmc_sched_entry_avoid.sv
rtl/tmc_sched_rq.sv
rtl/tmc_sched_rq_pick.sv
rtl/tmc_sched_wq.sv
rtl/tmc_sched_corr_table.sv
rtl/tmc_sched_corr.sv
rtl/tmc_sched_soon.sv
rtl/tmc_sched_issue.sv
rtl/tmc_sched.sv
rtl/tmc_ecc_enc.sv
rtl/tmc_ecc_dec.sv
rtl/tmc_phy_if_wdata.sv
rtl/tmc_phy_if_rdata.sv
rtl/tmc_phy_if.sv
rtl/tmc_prac_abo.sv
rtl/tmc_prac_cadence.sv
rtl/tmc_prac_raa.sv
rtl/tmc_prac_throttle.sv
rtl/tmc_prac.sv
rtl/tmc_maint_arb.sv
rtl/tmc_refresh.sv
rtl/tmc_ras_log.sv
rtl/tmc_ras_scrub.sv
rtl/tmc_ras.sv
rtl/tmc_init_seq_power.sv
rtl/tmc_init_seq.sv
rtl/tmc_subch.sv
rtl/tmc_top.sv
