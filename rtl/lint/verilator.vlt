`verilator_config
// Later units (refresh, PRAC, RAS, init) consume these subchannel signals
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmc_subch.sv" -match "*alert*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmc_subch.sv" -match "*quiet*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmc_subch.sv" -match "*maint_ack*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmc_subch.sv" -match "*dec_syndrome*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmc_subch.sv" -match "*dec_device*"
