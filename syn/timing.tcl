# Slow-corner setup timing of the linked synthesized netlists, before placement
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
                    [glob $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}
set reports $::env(REPORTS_DIR)
set levels [expr {[info exists ::env(LEVELS)] ? $::env(LEVELS) : ""}]

# The reader takes no parameter list on an instance, and the lists that Yosys writes on a black
# box repeat only local parameters and default values, so we drop them from the levels.
foreach netlist $::env(NETLISTS) {
  if {[lsearch -exact $levels [file tail [file dirname $netlist]]] >= 0} {
    set file [open $netlist]
    set text [read $file]
    close $file
    regsub -all {#\(\s*(\.\w+\([^()]*\)\s*,?\s*)*\)} $text {} text
    set netlist $reports/[file tail [file dirname $netlist]].v
    set file [open $netlist w]
    puts -nonewline $file $text
    close $file
  }
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc [file dirname [info script]]/constraint.sdc

# The reset net is one unbuffered net before placement, so only data pins are timed here.
set_false_path -from [get_ports rst_n]

proc leaf_count {inst} {
  set count 0
  set children [$inst child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      incr count
    } else {
      incr count [leaf_count $child]
    }
  }
  $children finish
  return $count
}

# Unit instances: every hierarchical child of a level, the top being a level or a unit itself
set units {}
proc find_units {inst path} {
  global units levels
  set glue 0
  set children [$inst child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    set module [get_name [$child cell]]
    if {[$child is_leaf]} {
      incr glue
    } elseif {[lsearch -exact $levels $module] >= 0} {
      find_units $child [get_full_name $child]
    } else {
      lappend units [list [get_full_name $child] $module [leaf_count $child] $child]
    }
  }
  $children finish
  lappend units [list $path [get_name [$inst cell]] $glue ""]
}
set top [sta::top_instance]
if {[lsearch -exact $levels $::env(DESIGN_NAME)] >= 0} {
  find_units $top $::env(DESIGN_NAME)
} else {
  lappend units [list $::env(DESIGN_NAME) $::env(DESIGN_NAME) [leaf_count $top] ""]
}

set file [open $reports/units.txt w]
foreach unit $units {
  puts $file [join [lrange $unit 0 2] "\t"]
}
close $file

proc write_path_ends {file tag path_ends} {
  foreach path_end $path_ends {
    puts $file [join [list $tag [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]] \
      [format %.1f [get_property $path_end slack]]] "\t"]
  }
}

# Worst path into each unit through its data inputs, which is where units meet
set file [open $reports/timing_inputs.txt w]
foreach unit $units {
  set inst [lindex $unit 3]
  if {$inst == ""} {
    continue
  }
  set pins {}
  foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
    if {[lsearch -exact {clk rst_n} [get_property $pin lib_pin_name]] < 0} {
      lappend pins $pin
    }
  }
  if {$pins != {}} {
    write_path_ends $file [lindex $unit 0] \
      [find_timing_paths -path_delay max -through $pins -group_path_count 1]
  }
}
close $file

# Every endpoint a traced output bus reaches (TRACE lists module/port pairs)
set file [open $reports/timing_trace.txt w]
set trace [expr {[info exists ::env(TRACE)] ? $::env(TRACE) : ""}]
foreach item $trace {
  lassign [split $item /] module port
  foreach unit $units {
    if {[lindex $unit 1] != $module || [lindex $unit 3] == ""} {
      continue
    }
    set pins {}
    foreach pin [get_pins -of_objects [lindex $unit 3] -filter "direction == output"] {
      if {[string match "$port\\\[*" [get_property $pin lib_pin_name]]
          || [get_property $pin lib_pin_name] == $port} {
        lappend pins $pin
      }
    }
    if {$pins == {}} {
      error "trace: $module has no output $port"
    }
    write_path_ends $file "[lindex $unit 0]/$port" \
      [find_timing_paths -path_delay max -through $pins -group_path_count 1000000 \
         -endpoint_path_count 1]
  }
}
close $file

report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -format summary \
  > $reports/timing_summary.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $reports/timing_paths.txt
report_wns
report_tns
