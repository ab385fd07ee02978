# Extra hold repair after the clock tree, for units named in config.mk

# The flow's own repair stops at 20 % more buffers. A unit laid out alone whose input
# ports load thousands of registers straight away needs far more than that, because
# every such path must be padded by the whole clock latency (about 200 ps at WC).
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 80 -verbose

detailed_placement
check_placement -verbose
