rtl/tmc_pkg.sv
rtl/tmc_reg_pkg.sv
rtl/tmc_regs_map.sv
rtl/tmc_regs.sv
+incdir+dv/unit/regs
dv/unit/regs/tb_regs.sv
