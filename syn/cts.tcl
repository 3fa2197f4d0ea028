# Repair hold once more without the flow's cap of hold buffers at a fifth of
# the cells, so that a unit whose short paths need more buffers than that is
# not left failing hold.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
