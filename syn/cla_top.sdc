# Coloane-ACL constraints, times in ps and loads in fF (ASAP7 units)

current_design cla_top

set clock_period 1667

# Port budgets
set input_delay_max  333
set input_delay_min  40
set output_delay_max 333
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports i_clk]

# Inputs
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_input_delay -max $input_delay_max -clock clk [get_ports i_rst_n]
set_input_delay -min $input_delay_min -clock clk [get_ports i_rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_load 2.0 [all_outputs]

# The synchronous reset reaches every register of the block and gets its
# buffer tree only at placement, so the synthesis step sets untimed_reset to 1
# and the reset paths are cut there. The layout reads its own constraints,
# which time the reset from the clock tree step on.
if {[info exists untimed_reset] && $untimed_reset} {
  set_false_path -from [get_ports i_rst_n]
}

# Synthesis gives spare time back for area until its own estimate of the
# layout just meets the clock, which left the worst paths of the ideal-clock
# timing a few tens of ps either side of zero. The synthesis step sets
# build_margin while it builds the netlist, so the build keeps this much setup
# margin, and takes it off again before its reports.
set setup_margin 40
if {[info exists build_margin] && $build_margin} {
  set_clock_uncertainty -setup $setup_margin [get_clocks clk]
}
