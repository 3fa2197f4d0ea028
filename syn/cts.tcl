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

repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100
detailed_placement
