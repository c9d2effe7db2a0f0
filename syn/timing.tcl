# Slow-corner setup timing of the linked synthesized netlists, before placement
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
set sections [expr {[info exists ::env(SECTIONS)] ? $::env(SECTIONS) : ""}]
set corners {WC SS}
# the minimum port delays of the parts come from the fast corner
if {$sections != ""} {
  set corners {WC SS BC FF}
  define_corners WC BC
}
foreach {corner pattern} $corners {
  foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_${pattern}_nldm_*.lib*] \
                      [glob $lib_dir/fakeregfile_*.lib]] {
    if {$sections != ""} {
      read_liberty -corner $corner $lib
    } else {
      read_liberty $lib
    }
  }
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

# Port delays of every instance of a part, as the part's layout sees them. Wires have no delay
# yet, so a port's arrival is that of any pin on its net, and its required time follows from the
# slack at each load outside the part. Every figure is the worst over the instances.
proc worse {old new larger} {
  if {$old == ""} {
    return $new
  }
  if {$new == ""} {
    return $old
  }
  return [expr {$larger ? max($old, $new) : min($old, $new)}]
}

proc arrival {pin kind} {
  set best ""
  foreach rf {rise fall} {
    set value [get_property $pin arrival_${kind}_$rf]
    if {$value != "" && abs($value) < 1e9} {
      set best [worse $best $value [expr {$kind == "max"}]]
    }
  }
  return $best
}

# required time at a load of a driver, the earliest for setup and the latest for hold
proc required {driver load kind} {
  set best ""
  foreach rf {rise fall} {
    set arrival [get_property $driver arrival_${kind}_$rf]
    set slack [get_property $load slack_${kind}_$rf]
    if {$arrival == "" || $slack == "" || abs($arrival) > 1e9 || abs($slack) > 1e9} {
      continue
    }
    set value [expr {$kind == "max" ? $arrival + $slack : $arrival - $slack}]
    set best [worse $best $value [expr {$kind == "min"}]]
  }
  return $best
}

# pins of a net and of its parts inside the instances below it
proc leaf_pins {net} {
  set leaves {}
  foreach pin [get_pins -of_objects $net] {
    if {[get_property $pin is_hierarchical]} {
      lappend leaves {*}[leaf_pins [get_nets [get_full_name $pin]]]
    } else {
      lappend leaves $pin
    }
  }
  return $leaves
}

# loads of an output outside its instance, also inside the other instances it enters and beyond
# the output ports of the instances around it
proc outside_loads {hier_pin} {
  set loads {}
  set todo [list [get_nets -of_objects $hier_pin] $hier_pin]
  while {$todo != {}} {
    set todo [lassign $todo net from]
    lappend loads {*}[get_ports -quiet -of_objects $net -filter "direction == output"]
    foreach pin [get_pins -of_objects $net] {
      if {[get_property $pin direction] != "input"} {
        continue
      }
      if {![get_property $pin is_hierarchical]} {
        lappend loads $pin
      } elseif {[get_full_name $pin] != [get_full_name $from]} {
        lappend todo [get_nets [get_full_name $pin]] $pin
      }
    }

    # A net inside an instance has the name of the port it drives, and the pin of that name
    # leads to the net outside. A part's output that leaves its unit, such as the issue
    # stage's command slots, reaches its loads only this way.
    set above [get_pins -quiet [get_full_name $net]]
    if {[llength $above] == 1 && [get_property $above direction] == "output"
        && [get_full_name $above] != [get_full_name $from]} {
      lappend todo [get_nets -of_objects $above] $above
    }
  }
  return $loads
}

foreach module $sections {
  set figures [dict create]
  set instances {}
  foreach unit $units {
    if {[lindex $unit 1] != $module || [lindex $unit 3] == ""} {
      continue
    }
    lappend instances [lindex $unit 0]
    foreach pin [get_pins -of_objects [lindex $unit 3]] {
      set port [get_property $pin lib_pin_name]
      if {$port == "clk"} {
        continue
      }
      set inner [leaf_pins [get_nets [get_full_name $pin]]]
      set max ""
      set min ""
      if {[get_property $pin direction] == "input"} {
        set kind input
        foreach leaf $inner {
          set max [worse $max [arrival $leaf max] 1]
          set min [worse $min [arrival $leaf min] 0]
        }
      } else {
        # output delays are the period less the required time, and minus the hold requirement
        set kind output
        foreach driver $inner {
          if {[get_property $driver direction] != "output"} {
            continue
          }
          foreach load [outside_loads $pin] {
            set value [required $driver $load max]
            if {$value != ""} {
              set max [worse $max [expr {$::clk_period - $value}] 1]
            }
            set value [required $driver $load min]
            if {$value != ""} {
              set min [worse $min [expr {-$value}] 0]
            }
          }
        }
      }
      if {[dict exists $figures $port]} {
        lassign [dict get $figures $port] kind old_max old_min
        set max [worse $old_max $max 1]
        set min [worse $old_min $min 0]
      }
      dict set figures $port [list $kind $max $min]
    }
  }
  if {$instances == {}} {
    error "sections: $module has no instance in $::env(DESIGN_NAME)"
  }

  # A bit that no timed path reaches keeps the budget of a whole unit.
  set lines [dict create]
  set budgeted 0
  dict for {port figure} $figures {
    lassign $figure kind max min
    foreach {bound value share} [list max $max 0.40 min $min 0.05] {
      if {$value == ""} {
        set value [expr {$::clk_period * $share}]
        incr budgeted
      }
      dict lappend lines [list $kind $bound [format %.1f $value]] $port
    }
  }
  file mkdir $reports/ports
  set file [open $reports/ports/$module.sdc w]
  puts $file "# $module as in [join $instances {, }] of the linked $::env(DESIGN_NAME) netlist\
    (make synth TOP=$::env(DESIGN_NAME)), max at WC and min at BC"
  puts $file "# $budgeted of the [expr {2 * [dict size $figures]}] figures have no timed path\
    and keep the budgets of 40% and 5%"
  dict for {key ports} $lines {
    lassign $key kind bound value
    puts $file "set_${kind}_delay -$bound $value -clock clk -reference_pin \$reference\
      \[get_ports {[lsort -dictionary $ports]}\]"
  }
  close $file
}

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $reports/timing_paths.txt
report_wns
report_tns
