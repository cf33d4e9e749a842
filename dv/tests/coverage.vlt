`verilator_config
// Coverage points of the design only: the testbench and the macro models
// (see coverage_exclusions.txt) are left out of the build
coverage_off -file "*dv/*"
coverage_off -file "*rtl/macros/*"
