# HOLD REPAIR
# A unit with many wide register-to-register copies, such as the NCO pipeline stages, needs more
# hold buffers than repair_timing inserts by default (a fifth of the instances). The endpoints
# left by the stock repair are fixed here with a higher limit, before detailed placement.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
