# Verilog netlist from the synthesis database, for flows that do not write 1_synth.v
read_db $::env(GLS_ODB)
write_verilog $::env(GLS_NETLIST)
