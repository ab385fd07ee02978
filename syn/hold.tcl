# Hold repair after the clock tree, with a larger buffer budget than the flow gives

# The clock uncertainty of the SDC also applies to hold, so most short paths at
# the fast corner need padding. The flow's own repair stops at 20 % extra buffers,
# which leaves hundreds of endpoints short on a unit like kl_ecn.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 80 -verbose

detailed_placement
check_placement -verbose
