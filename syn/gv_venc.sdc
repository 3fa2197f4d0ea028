# ASAP7 times are in picoseconds
set clock_port clk
set clock_period 1667

# external budgets: the APB and AXI peers register their side of every port
set input_delay_max 500
set output_delay_max 500

# Port delays are set against a virtual clock whose source latency stands for
# the insertion delay of the clock tree, because the peers' registers sit on
# the same tree. Against the ideal clock at the port, hold repair padded the
# inputs by the whole insertion delay, and the pads also lengthened the long
# paths from the same inputs. The value lies between the tree's delay at the
# slow corner (250 to 300 ps in the larger units) and at the fast corner
# (about half of it), so that the inputs at the slow corner and the outputs
# at the fast corner both need few hold buffers.
set clock_insertion 200

# Hold budgets between units. A driving unit holds its outputs until 175 ps
# and a receiving unit takes a change from 150 ps on, so that the 25 ps
# between them cover the skew between the clock roots of two units whose
# trees are built apart. The clock distribution of the top level must keep
# that skew within 25 ps. Most of the budget lies on the inputs, because the
# fast corner's tree delay falls by about 40 ps from the global route
# estimate to the extracted wires, which leaves outputs short of hold after
# routing where their check is later.
set skew_between_units 25
set output_delay_min 25
set input_delay_min [expr {-$output_delay_min - $skew_between_units}]

create_clock -name clk -period $clock_period [get_ports $clock_port]
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_ports]

# same latency on clk until the tree is built and propagated
set_clock_latency $clock_insertion [get_clocks clk]

# rst_n stays among the data inputs, because resets are timed as data until
# the reset tree is buffered after placement
set clock_index [lsearch [all_inputs] [get_ports $clock_port]]
set data_inputs [lreplace [all_inputs] $clock_index $clock_index]

set_input_delay -clock clk_ports -max $input_delay_max $data_inputs
set_input_delay -clock clk_ports -min $input_delay_min $data_inputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]
