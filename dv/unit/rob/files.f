rtl/tmc_pkg.sv
rtl/tmc_rob_pkg.sv
rtl/tmc_fifo.sv
rtl/sim/fakeregfile_model.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/tmc_ram_1r1w.sv
rtl/tmc_rob_bank.sv
rtl/tmc_rob_fetch.sv
rtl/tmc_rob_beat.sv
rtl/tmc_rob.sv
dv/unit/rob/tb_rob_pkg.sv
dv/unit/rob/tb_rob.sv
