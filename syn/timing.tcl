# Setup timing of a synthesized unit at the slow corner, one line per endpoint
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
                    [glob $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}
set stage [expr {[info exists ::env(STAGE)] ? $::env(STAGE) : "1_synth"}]
read_db $::env(RESULTS_DIR)/$stage.odb
read_sdc $::env(RESULTS_DIR)/$stage.sdc

# Before placement the reset net is one unbuffered net, so paths from it are not timed there.
if {$stage == "1_synth"} {
  set_false_path -from [get_ports rst_n]
}

report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -format end \
  > $::env(REPORTS_DIR)/timing_end.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $::env(REPORTS_DIR)/timing_paths.txt
report_wns
report_tns
exit
