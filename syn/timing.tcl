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

# Port budgets of every layout target, from the linked timing of its instances. A path between
# two targets runs through the first target's logic to its output, then through wires and the
# glue of the wiring levels, then through the second target's logic. At every port we stretch
# the linked delays of the worst path through it until they fill the period, so each piece of
# the path (a target, the glue, a target that the path only passes through) gets its own delay
# and a share of the slack in proportion to it. Each side of a port then gives up half of the
# wire allowance. The budgets of any path, the glue between them and an allowance at each
# boundary it crosses fit in one period. Several loads or instances take the worst figure.
# Minimum delays are the earliest linked arrivals at the fast corner, which the driving target
# must keep.
set wire_allowance [expr {$clk_period * 0.05}]
# A registered output needs its flop's clock-to-output and the flow's output buffer after
# layout, which the unplaced netlist underestimates: 131.6 ps at WC in a tmc_prac layout
# (DFFHQx4 into BUFx3). No output of a target is therefore budgeted less than this floor, and
# an input wired straight from it gives up the difference. An input that the floor would
# raise on its own could sit on a path through its target, whose output keeps its figure, so
# inputs are only moved with their drivers.
set launch_floor 140.0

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

# earliest setup required time at a pin, the arrival (at the net's driver) plus the slack
proc required {pin {driver ""}} {
  set best ""
  foreach rf {rise fall} {
    set value [get_property [expr {$driver == "" ? $pin : $driver}] arrival_max_$rf]
    set slack [get_property $pin slack_max_$rf]
    if {$value != "" && $slack != "" && abs($value) < 1e9 && abs($slack) < 1e9} {
      set best [worse $best [expr {$value + $slack}] 0]
    }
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

# Loads of an output outside its instance, also inside the other instances it enters and beyond
# the output ports of the instances around it. The instance pins it enters go to ::entered.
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
        lappend ::entered [get_full_name $pin]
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

# Ports of a target on a path that only passes through it. Both ends of such a path would give
# up half of the allowance, which leaves a short path less than its own delay, so they give up
# none. syn/through.tcl lists them from the target's own netlist, where every input and output
# is a path end, because asking the linked design for every such path held over 20 GB.
proc through_ports {module} {
  set ports [dict create]
  set file [open $::env(THROUGH_DIR)/$module.txt]
  foreach port [split [string trim [read $file]] "\n"] {
    dict set ports $port 1
  }
  close $file
  return $ports
}

# The worst path through a port, stretched to fill the period, crosses it at this point
proc stretched {latest need} {
  global clk_period
  set length [expr {$latest + $clk_period - $need}]
  return [expr {$length > 0 ? $latest * $clk_period / $length : $latest}]
}

# A port's figures, merged with those of the same port on another instance
proc add_figure {figures_name port kind max earliest} {
  upvar $figures_name figures
  set min ""
  if {$earliest != ""} {
    set min [expr {$kind == "input" ? $earliest : -$earliest}]
  }
  if {[dict exists $figures $port]} {
    lassign [dict get $figures $port] kind old_max old_min
    set max [worse $old_max $max 1]
    set min [worse $old_min $min 0]
  }
  dict set figures $port [list $kind $max $min]
}

# round a delay up to the 0.1 ps of the section, so that rounding never widens a budget
proc ceil_tenth {value} {
  return [format %.1f [expr {ceil($value * 10.0 - 1e-6) / 10.0}]]
}

set budgets [dict create]
set all_figures [dict create]
set raised [dict create]
set target_of [dict create]
set through_of [dict create]
set connections {}
foreach module $sections {
  set figures [dict create]
  set instances {}
  foreach unit $units {
    # the host ports are uniquified by their parameter (tmc_axi_port$tmc_top.g_port[0].u_port)
    if {[lindex [split [lindex $unit 1] "\$"] 0] != $module || [lindex $unit 3] == ""} {
      continue
    }
    lappend instances [lindex $unit 0]
    dict set target_of [lindex $unit 0] $module
    set through [through_ports $module]
    foreach port [dict keys $through] {
      dict set through_of $module $port 1
    }
    foreach pin [get_pins -of_objects [lindex $unit 3]] {
      set port [get_property $pin lib_pin_name]
      if {$port == "clk"} {
        continue
      }
      set inner [leaf_pins [get_nets [get_full_name $pin]]]
      set latest ""
      set earliest ""
      set need ""
      if {[get_property $pin direction] == "input"} {
        set kind input
        foreach leaf $inner {
          set latest [worse $latest [arrival $leaf max] 1]
          set earliest [worse $earliest [arrival $leaf min] 0]
          set need [worse $need [required $leaf] 0]
        }
      } else {
        set kind output
        set ::entered {}
        set loads [outside_loads $pin]
        set drivers {}
        foreach leaf $inner {
          if {[get_property $leaf direction] == "output"} {
            lappend drivers $leaf
          }
        }

        # an output wired straight from an input takes its arrival at the loads
        foreach driver [expr {$drivers != {} ? $drivers : $loads}] {
          if {[catch {arrival $driver max} value]} {
            continue
          }
          set latest [worse $latest $value 1]
          set earliest [worse $earliest [arrival $driver min] 0]
          foreach load $loads {
            set need [worse $need [required $load $driver] 0]
          }
        }
        foreach entered $::entered {
          lappend connections $module $port $entered
        }
      }

      # max at WC from the stretched arrival, min at BC from the driver's own earliest arrival
      set max ""
      if {$latest != "" && $need != ""} {
        set point [stretched $latest $need]
        set share [expr {[dict exists $through_of $module $port] ? 0.0 : $wire_allowance / 2.0}]
        if {$kind == "output" && $point - $share < $launch_floor} {
          set shift [expr {$launch_floor + $share - $point}]
          set point [expr {$point + $shift}]
          if {[dict exists $raised $module $port]} {
            set shift [expr {max($shift, [dict get $raised $module $port])}]
          }
          dict set raised $module $port $shift
        }
        set max [expr {$kind == "input" ? $point + $share : $clk_period - $point + $share}]
      }
      add_figure figures $port $kind $max $earliest
    }
  }
  if {$instances == {}} {
    error "sections: $module has no instance in $::env(DESIGN_NAME)"
  }
  dict set all_figures $module [list $instances $figures]
}

# An input wired straight from a raised output moves with it, and a target that such an input
# passes through moves its through outputs as far, whose loads then move in turn. We do not
# know which through output a moved input reaches, so all of them move. A port moves once by
# the largest shift that reaches it. An input behind the glue of a wiring level keeps its
# figure.
set applied $raised
proc move {module port shift} {
  global all_figures applied
  set done [expr {[dict exists $applied $module $port] ? [dict get $applied $module $port] : 0.0}]
  if {$shift <= $done} {
    return 0
  }
  lassign [dict get $all_figures $module] instances figures
  lassign [dict get $figures $port] kind max min
  if {$max == ""} {
    return 0
  }
  set step [expr {$kind == "input" ? $shift - $done : $done - $shift}]
  dict set figures $port [list $kind [expr {$max + $step}] $min]
  dict set all_figures $module [list $instances $figures]
  dict set applied $module $port $shift
  return 1
}

set pending $raised
set moved 0
while {[dict size $pending] > 0} {
  set reached [dict create]
  foreach {module port entered} $connections {
    if {![dict exists $pending $module $port]} {
      continue
    }
    set inst [string range $entered 0 [expr {[string last / $entered] - 1}]]
    if {![dict exists $target_of $inst]} {
      continue
    }
    set load_module [dict get $target_of $inst]
    set load_port [string range $entered [expr {[string last / $entered] + 1}] end]
    if {[move $load_module $load_port [dict get $pending $module $port]]} {
      incr moved
      dict lappend reached $load_module $load_port
    }
  }
  set pending [dict create]
  dict for {module ports} $reached {
    set shift 0.0
    foreach port $ports {
      if {[dict exists $through_of $module $port]} {
        set shift [expr {max($shift, [dict get $applied $module $port])}]
      }
    }
    if {$shift > 0.0 && [dict exists $through_of $module]} {
      set figures [lindex [dict get $all_figures $module] 1]
      foreach port [dict keys [dict get $through_of $module]] {
        if {![dict exists $figures $port]} {
          continue
        }
        lassign [dict get $figures $port] kind
        if {$kind == "output" && [move $module $port $shift]} {
          dict set pending $module $port $shift
        }
      }
    }
  }
}
set lifted 0
dict for {module ports} $raised {
  incr lifted [dict size $ports]
}
puts "sections: $lifted outputs raised to the launch floor, $moved inputs moved with them"

# Port budgets of the glue of each wiring level, its own cells with the units cut out
# (syn/glue.py, whose map names the linked pin behind every port bit). A glue port takes the
# stretched linked arrival of the worst path through it, as a target's port does. Facing a
# target that gives up half of the wire allowance there, it takes half of that half, because
# the glue layout holds the wire from its pins to its cells, and the rest is left for the wire
# between the two. An input from a raised output of a target moves with it. Its cells are the
# leaf cells directly below the level's instance.
set glue_levels [expr {[info exists ::env(GLUE)] ? $::env(GLUE) : ""}]
proc glue_leaves {net prefix} {
  set leaves {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin is_hierarchical]} {
      continue
    }
    set name [get_full_name $pin]
    if {$prefix != ""} {
      if {[string first $prefix/ $name] != 0} {
        continue
      }
      set name [string range $name [string length $prefix/] end]
    }
    if {[llength [split $name /]] == 2} {
      lappend leaves $pin
    }
  }
  return $leaves
}

foreach level $glue_levels {
  set file [open $::env(GLUE_DIR)/$level.map]
  set map [split [string trim [read $file]] "\n"]
  close $file
  set figures [dict create]
  set instances {}
  foreach unit $units {
    if {[lindex $unit 1] != $level} {
      continue
    }
    set path [lindex $unit 0]
    set prefix [expr {$level == $::env(DESIGN_NAME) ? "" : $path}]
    lappend instances $path
    foreach line $map {
      lassign [split $line "\t"] port kind pin
      if {$port == "clk"} {
        continue
      }
      set where [expr {$prefix == "" ? $pin : "$prefix/$pin"}]
      if {[string first / $pin] >= 0} {
        set net [get_nets -quiet -of_objects [get_pins -quiet $where]]
      } else {
        set net [get_nets -quiet $where]
      }
      if {[llength $net] != 1} {
        error "glue: no single net at $where for $level/$port"
      }
      set latest ""
      set earliest ""
      set need ""
      foreach leaf [glue_leaves $net $prefix] {
        if {[get_property $leaf direction] != $kind} {
          continue
        }
        set latest [worse $latest [arrival $leaf max] 1]
        set earliest [worse $earliest [arrival $leaf min] 0]
        set need [worse $need [required $leaf] 0]
      }
      # half of a target's share of the wire allowance, and its launch floor
      set share 0.0
      set shift 0.0
      set inst [string range $where 0 [expr {[string last / $where] - 1}]]
      if {[dict exists $target_of $inst]} {
        set target [dict get $target_of $inst]
        set target_port [string range $where [expr {[string last / $where] + 1}] end]
        if {![dict exists $through_of $target $target_port]} {
          set share [expr {$wire_allowance / 4.0}]
        }
        if {$kind == "input" && [dict exists $applied $target $target_port]} {
          set shift [dict get $applied $target $target_port]
        }
      }
      set max ""
      if {$latest != "" && $need != ""} {
        set point [expr {[stretched $latest $need] + $shift}]
        set max [expr {$kind == "input" ? $point - $share : $clk_period - $point - $share}]
      }
      add_figure figures $port $kind $max $earliest
    }
  }
  if {$instances == {}} {
    error "glue: $level has no instance in $::env(DESIGN_NAME)"
  }
  dict set all_figures $level [list $instances $figures]
}

foreach module [concat $sections $glue_levels] {
  lassign [dict get $all_figures $module] instances figures

  # A bit that no timed path reaches (a constant or a bit without loads) is on no path of the
  # chip, and gets no delay, so that a layout never times a path through it tighter than its
  # own registers. The reset, which is not timed before placement, keeps the top's 40% and 5%.
  set lines [dict create]
  set untimed 0
  dict for {port figure} $figures {
    lassign $figure kind max min
    set timed [expr {$max != ""}]
    if {!$timed} {
      set max [expr {$port == "rst_n" ? $clk_period * 0.40 : 0.0}]
      incr untimed
    }
    # An untimed input can still pass straight to a timed output, so it keeps the hold budget.
    if {$min == ""} {
      set min [expr {$port == "rst_n" || $kind == "input" ? $clk_period * 0.05 : 0.0}]
    }
    set max [ceil_tenth $max]
    set min [format %.1f [expr {floor($min * 10.0 + 1e-6) / 10.0}]]
    dict set budgets $module $port [list $max $min $timed]
    dict lappend lines [list $kind max $max] $port
    dict lappend lines [list $kind min $min] $port
  }
  file mkdir $reports/ports
  set name [expr {[lsearch -exact $glue_levels $module] >= 0 ? "${module}_glue" : $module}]
  set file [open $reports/ports/$name.sdc w]
  puts $file "# $module as in [join $instances {, }] of the linked $::env(DESIGN_NAME) netlist\
    (make synth TOP=$::env(DESIGN_NAME)), max at WC and min at BC"
  set passing [expr {[dict exists $through_of $module] ? [dict size [dict get $through_of $module]] : 0}]
  puts $file "# wire allowance [format %.1f $wire_allowance] ps, $untimed of the\
    [dict size $figures] ports have no timed path, $passing are on paths through the target"
  dict for {key ports} $lines {
    lassign $key kind bound value
    puts $file "set_${kind}_delay -$bound $value -clock clk -reference_pin \$reference\
      \[get_ports {[lsort -dictionary $ports]}\]"
  }
  close $file
}

# Every output of a target that reaches an input of another target by wire: the time the two
# budgets leave, against the period less the wire allowance, and the earliest arrival that the
# driver keeps against the one the load assumes. A pair with an untimed bit has no path to split.
set boundaries {}
foreach {module port entered} $connections {
  set inst [string range $entered 0 [expr {[string last / $entered] - 1}]]
  if {![dict exists $target_of $inst]} {
    continue
  }
  set load_module [dict get $target_of $inst]
  set load_port [string range $entered [expr {[string last / $entered] + 1}] end]
  lassign [dict get $budgets $module $port] out_max out_min out_timed
  lassign [dict get $budgets $load_module $load_port] in_max in_min in_timed
  # a side on a path through its target gives up no allowance
  set limit [expr {$clk_period - $wire_allowance}]
  foreach {side side_port} [list $module $port $load_module $load_port] {
    if {[dict exists $through_of $side $side_port]} {
      set limit [expr {$limit + $wire_allowance / 2.0}]
    }
  }
  if {$out_timed && $in_timed} {
    lappend boundaries [join [list $module/$port $load_module/$load_port \
      [format %.1f [expr {2 * $clk_period - $out_max - $in_max}]] [format %.1f $limit] \
      [format %.1f [expr {-$out_min}]] $in_min] "\t"]
  }
}
set file [open $reports/boundaries.txt w]
puts -nonewline $file [join [lsort -unique $boundaries] "\n"]
close $file
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $reports/timing_paths.txt
report_wns
report_tns
