# Timing constraints of klatovy_ldpc and of its units built alone, times in ps
set clock_period 2222
set io_max [expr {0.25 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 40 [get_clocks clk]

# Hold keeps a smaller margin. The 40 ps of setup covers jitter across a whole
# period, while a hold check compares two edges of one clock cycle, so only the
# skew left after the clock tree matters there. 10 ps keeps a guard over the
# router's skew estimate without padding every short path with buffers.
set_clock_uncertainty -hold 10 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_n only reaches asynchronous clear pins. In the chip it feeds kl_sync_reset,
# whose two flops retime its release, and the synchronized reset is timed from them.
# The delays below only give the port its minimum and maximum, which every port must have.
set_input_delay -max $io_max -clock clk [get_ports rst_n]
set_input_delay -min $io_min -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
