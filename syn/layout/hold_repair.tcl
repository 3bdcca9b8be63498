# Hold repair behind the clock tree, with room for more buffers
#
# The clock uncertainty of the constraints also applies to hold, so at the
# fast corner most short register-to-register paths need a buffer or two.
# The flow's own repair stops at buffers for a fifth of the cells, which
# leaves units with many such paths short, so this pass may add up to
# three times as many. Where even that is not enough it stops with a
# warning, and the sign-off table shows the hold slack that is left.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 \
  -warn_on_max_buffer_count
detailed_placement
check_placement -verbose
