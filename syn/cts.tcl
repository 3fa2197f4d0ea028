# Repair hold once more without the flow's cap of hold buffers at a fifth of
# the cells, so that a unit whose short paths need more buffers than that is
# not left failing hold.
set hold_margin $::env(HOLD_SLACK_MARGIN)

# The address pins of the writer's ring RAM ended 3 ps short of hold at the
# fast corner after routing with the shared margin, so that unit takes a
# wider one.
if {$::env(DESIGN_NAME) eq "gv_bsw"} {
  set hold_margin [expr {$hold_margin + 20}]
}

# Output ports are repaired against a hold check 20 ps later than the
# constraint's until global routing ends (syn/global_route.tcl). They are
# checked against the fixed latency of the virtual clock, and the fast
# corner's tree delay falls by up to 40 ps from the estimates on which repair
# runs to the extracted wires, which left outputs short of hold after routing.
set_clock_uncertainty -hold 20 -from [get_clocks clk] -to [get_clocks clk_ports]

repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100
detailed_placement
