rtl/tmc_pkg.sv
rtl/tmc_init_seq_power.sv
rtl/tmc_init_seq.sv
dv/unit/init_seq/tb_init_seq.sv
