# Layout constraints of cla_top, times in ps and loads in fF (ASAP7 units)

current_design cla_top

set clock_period 1667

# Port budgets, as in synthesis
set input_delay_max  333
set input_delay_min  40
set output_delay_max 333
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports i_clk]

# Data inputs only. The reset has no buffer tree before placement, so
# reset_timing.tcl adds its delays at the clock tree step.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_load 2.0 [all_outputs]
