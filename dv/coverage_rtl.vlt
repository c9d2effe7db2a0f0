`verilator_config

// Coverage points in the RTL only, none in the testbench code
coverage_off -file "dv/*"
