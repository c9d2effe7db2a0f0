# 480 MHz controller clock; ASAP7 works in picoseconds
set clk_period 2080
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# port delays of the layout target, kept apart so that a change of them does not synthesize again
set syn_dir [expr {[info exists ::env(SYN_DIR)] ? $::env(SYN_DIR) : [file dirname [info script]]}]
source [file join $syn_dir port_delays.sdc]
