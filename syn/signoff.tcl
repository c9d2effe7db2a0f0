# Routed-design checks: setup and hold at the slow and the fast corner, unrouted nets
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
define_corners WC BC
foreach {corner pattern} {WC SS BC FF} {
  foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_${pattern}_nldm_*.lib*] \
                      [glob $lib_dir/fakeregfile_*.lib]] {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]

# The flow extracts one typical RC set, and we apply it to both corners.
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "signoff: 6_final.spef is missing, so the routed wires cannot be timed"
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}

set file [open $::env(REPORTS_DIR)/signoff.txt w]
puts $file "unrouted_nets $unrouted"
foreach corner {WC BC} {
  foreach {name min_max} {setup -max hold -min} {
    puts $file "${name}_wns_$corner [format %.1f [sta::worst_slack -corner $corner $min_max]]"
    puts $file "${name}_tns_$corner\
      [format %.1f [sta::total_negative_slack -corner $corner $min_max]]"
    report_checks -corner $corner -path_delay [string range $min_max 1 end] \
      -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/signoff_${name}_$corner.txt
  }
}
close $file
