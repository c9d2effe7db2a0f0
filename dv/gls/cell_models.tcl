# Cell library for Verilator: every ASAP7 cell as its Liberty function
yosys -import

foreach lib $::env(GLS_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
write_verilog -noattr $::env(GLS_CELL_MODELS)
