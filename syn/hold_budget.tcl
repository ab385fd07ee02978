# Second hold repair after the clock tree, with a larger buffer budget

# The flow's own repair stops at 20 % new buffers, too few where thousands of input
# bits each need a chain of them to cover the clock tree's insertion delay.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose

detailed_placement
check_placement -verbose
