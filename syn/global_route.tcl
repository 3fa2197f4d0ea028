# output ports back to the constraint's own hold check
unset_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_ports]
