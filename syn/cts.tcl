# Repair hold once more without a cap on the hold buffers. Port delays are
# set against the clock at the port, and the tree delays the clock at the
# registers by 200 ps and more at the slow corner, so a unit whose ports
# feed many registers directly needs more hold buffers than the default share
# of a fifth of its cells.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
