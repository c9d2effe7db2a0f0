# Port delays of one layout target
set design [get_name [[sta::top_instance] cell]]
set inputs [delete_from_list [all_inputs] $clk_port]

# Port delays are taken from the clock pin of one of the target's own registers. Once the tree is
# built, that pin's insertion delay stands for the latency that the registers on the far side of
# the port will have in the chip. Against the ideal clock edge, the minimum input delays missed
# hold at every register-file input of the reorder-buffer bank by up to 229 ps, and in the
# write buffer by up to 153 ps at its op-slot registers and register-file inputs, whose clock
# arrived 205 ps and 250 ps after the edge at the fast corner.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
if {$reference == ""} {
  error "constraint.sdc: $design has no register to take port delays from"
}

# Every layout target takes its port budgets from its section beside the config, which the
# linked synthesis of the whole design writes (syn/timing.tcl splits each boundary there). A
# unit without a section, timed alone by make synth TOP=<unit>, gets 40% of the period on each
# side of a port.
# The glue of a wiring level has a section of its own beside the level's.
set glue_variant [expr {[info exists ::env(FLOW_VARIANT)] && $::env(FLOW_VARIANT) == "glue"}]
set section [file join $syn_dir ports [expr {$glue_variant ? "${design}_glue" : $design}].sdc]
if {[file exists $section]} {
  source $section
} else {
  set_input_delay -max [expr $clk_period * 0.40] -clock clk -reference_pin $reference $inputs
  set_input_delay -min [expr $clk_period * 0.05] -clock clk -reference_pin $reference $inputs
  set_output_delay -max [expr $clk_period * 0.40] -clock clk -reference_pin $reference \
    [all_outputs]
  set_output_delay -min [expr $clk_period * 0.05] -clock clk -reference_pin $reference \
    [all_outputs]
}
