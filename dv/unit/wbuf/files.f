+define+TMC_SYNTH_MACROS
rtl/tmc_pkg.sv
rtl/sim/fakeregfile_model.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/tmc_ram_1r1w.sv
rtl/tmc_wbuf.sv
dv/unit/wbuf/tb_wbuf.sv
