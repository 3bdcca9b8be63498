# Hold repair behind the clock tree, with room for more buffers
#
# The clock uncertainty of the constraints also applies to hold, so at the
# fast corner most short register-to-register paths need a buffer or two.
# The flow's own repair stops at buffers for a fifth of the cells, which
# leaves units with many such paths short, so this pass may add up to
# twice as many.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40
detailed_placement
check_placement -verbose
