# Timing constraints of klatovy_ldpc and of its units built alone, times in ps
set clock_period 2222

# Unit budgets. The maximum delays add up to the period, so a path from a register of
# one unit to a register of another meets the clock when both layouts meet theirs. The
# minimum delays are each other's negative: the sender holds an output for input_min
# after the clock, and the receiver pads its inputs for the rest of its hold time.
set input_max [expr {0.4 * $clock_period}]
set output_max [expr {$clock_period - $input_max}]
set input_min 20
set output_min [expr {-$input_min}]

# A path straight from an input to an output would spend both budgets, so it gets a
# limit of its own beyond them. The top must find that time between the two neighbours.
set feedthrough_max [expr {0.4 * $clock_period}]

# Load of an output: the input pin of the buffer that drives every input (BUFx2, 0.51 fF
# at SS) and 50 um of signal wire at 0.173 fF/um
set output_load 9.2

create_clock -name clk -period $clock_period [get_ports clk]

# The port delays count from a virtual clock in synthesis and up to the clock tree. Once
# the tree is built, port_reference.tcl moves them onto clk at the registers that the
# tree reaches first and last.
create_clock -name clk_virtual -period $clock_period

set_clock_uncertainty -setup 40 [get_clocks {clk clk_virtual}]

# On-chip variation of 5 %, on clock paths both ways and on data paths in hold checks.
# The hold uncertainty covers the derate that the timer gives back on the part of the
# tree that a port's reference register shares with the register checked against it.
set_timing_derate -early 0.95
set_timing_derate -late -clock 1.05
set_clock_uncertainty -hold 10 [get_clocks {clk clk_virtual}]

# Every input but the clock, the reset of a unit included
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_input_delay -max $input_max -clock clk_virtual $data_inputs
set_input_delay -min $input_min -clock clk_virtual $data_inputs

set_output_delay -max $output_max -clock clk_virtual [all_outputs]
set_output_delay -min $output_min -clock clk_virtual [all_outputs]
set_load $output_load [all_outputs]

set_max_delay [expr {$clock_period + $feedthrough_max}] -from $data_inputs -to [all_outputs]

# In the whole top rst_n reaches only the two flops of kl_sync_reset, which retime its
# release. A unit gets the synchronized reset on rst_n and times it as data.
set reset_synchronizer [get_cells -quiet u_reset.*]
if {[llength $reset_synchronizer] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_synchronizer
}
