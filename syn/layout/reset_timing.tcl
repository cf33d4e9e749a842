# Reset timing once placement has buffered the reset, with the budgets of
# the data inputs

set_input_delay -max 333 -clock clk [get_ports i_rst_n]
set_input_delay -min 40 -clock clk [get_ports i_rst_n]
