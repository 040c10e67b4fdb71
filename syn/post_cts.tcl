# Hold repair after the clock tree stops at its default buffer limit in units with many short
# register-to-register paths, so it runs again here with a higher limit. The cells it adds are
# then legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
