# Timing constraints of klatovy_ldpc and of its units built alone, times in ps
set clock_period 2222
set io_max [expr {0.25 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Input delays count from a virtual clock of the same period. In the chip a unit's
# inputs come from registers on the same balanced tree, so once the unit's own tree is
# built the layout gives this clock a source latency equal to the tree's insertion
# delay at the slow corner. Against the ideal clock every input gained the tree's
# latency in its setup check and was padded for hold with that much delay in buffers.
# Synthesis has an ideal clock with no latency at any register, so this clock has none
# there either, and the whole top is timed as before.
create_clock -name clk_virtual -period $clock_period

set_clock_uncertainty -setup 40 [get_clocks {clk clk_virtual}]

# Hold keeps a smaller margin. The 40 ps of setup covers jitter across a whole
# period, while a hold check compares two edges of one clock cycle, so only the
# skew left after the clock tree matters there. 10 ps keeps a guard over the
# router's skew estimate without padding every short path with buffers.
set_clock_uncertainty -hold 10 [get_clocks {clk clk_virtual}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_input_delay -max $io_max -clock clk_virtual $data_inputs
set_input_delay -min $io_min -clock clk_virtual $data_inputs

# Outputs keep the ideal clock. A latency holds for every corner, and the slow corner's
# would ease their setup check and pad every output for hold at the fast corner.
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_n only reaches asynchronous clear pins. In the chip it feeds kl_sync_reset,
# whose two flops retime its release, and the synchronized reset is timed from them.
# The delays below only give the port its minimum and maximum, which every port must have.
set_input_delay -max $io_max -clock clk_virtual [get_ports rst_n]
set_input_delay -min $io_min -clock clk_virtual [get_ports rst_n]
set_false_path -from [get_ports rst_n]
