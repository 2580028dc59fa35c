# Hold repair of a unit with many ports

# Pad the short paths from the inputs once more, with a larger buffer budget.
# Every input starts 50 ps after the clock edge while its registers see the
# clock through the whole tree, so a unit with thousands of input bits needs
# more hold buffers than the repair after the clock tree allows by default.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
