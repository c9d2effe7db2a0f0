# Ports of a layout target on a path from one of its inputs to one of its outputs, from its own
# netlist. DESIGNS names the target's modules in NETLIST (the host ports have one per PORT).
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
                    [glob $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}

# The reader takes no parameter list on an instance (see syn/timing.tcl)
set file [open $::env(NETLIST)]
set text [read $file]
close $file
regsub -all {#\(\s*(\.\w+\([^()]*\)\s*,?\s*)*\)} $text {} text
set netlist $::env(OUT).v
set file [open $netlist w]
puts -nonewline $file $text
close $file
read_verilog $netlist
file delete $netlist

proc leaf_pins {net} {
  set leaves {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin is_hierarchical]} {
      lappend leaves {*}[leaf_pins [get_nets [get_full_name $pin]]]
    } else {
      lappend leaves $pin
    }
  }
  return $leaves
}

# With every path from or to a register false, a pin has a slack only on a path from an input
# to an output, so a port is on such a path when a pin of its net has one.
proc timed {port} {
  foreach pin [leaf_pins [get_nets -quiet [get_name $port]]] {
    foreach rf {rise fall} {
      set slack [get_property $pin slack_max_$rf]
      if {$slack != "" && abs($slack) < 1e9} {
        return 1
      }
    }
  }
  return 0
}

set found [dict create]
foreach design [split $::env(DESIGNS)] {
  link_design $design
  create_clock -name clk -period 2080 [get_ports clk]
  set ins {}
  foreach port [all_inputs] {
    if {[lsearch -exact {clk rst_n} [get_name $port]] < 0} {
      lappend ins $port
    }
  }
  set_input_delay 0 -clock clk $ins
  set_output_delay 0 -clock clk [all_outputs]
  set_false_path -from [all_registers]
  set_false_path -to [all_registers]
  foreach port [concat $ins [all_outputs]] {
    if {[timed $port]} {
      dict set found [get_name $port] 1
    }
  }
}

set file [open $::env(OUT) w]
puts -nonewline $file [join [lsort -dictionary [dict keys $found]] "\n"]
close $file
