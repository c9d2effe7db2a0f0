# Flat netlist for Verilator: cells become their Liberty functions, the register-file macros
# stay as instances and take their simulation models from rtl/sim.
yosys -import

foreach lib $::env(GLS_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach lib $::env(GLS_MACRO_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(GLS_NETLIST)
hierarchy -check -top $::env(GLS_UNIT)
flatten
opt_clean -purge
write_verilog -noattr $::env(GLS_SIM_NETLIST)
