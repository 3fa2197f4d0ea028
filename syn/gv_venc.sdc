# ASAP7 times are in picoseconds
set clock_port clk
set clock_period 1667

# external budgets: the APB and AXI peers register their side of every port
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports $clock_port]

# rst_n stays among the data inputs, because resets are timed as data until
# the reset tree is buffered after placement
set clock_index [lsearch [all_inputs] [get_ports $clock_port]]
set data_inputs [lreplace [all_inputs] $clock_index $clock_index]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
