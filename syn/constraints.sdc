# Timing constraints of a unit at 533 MHz

set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# Allow a fifth of the cycle outside the unit on each side, and no less than a fast flop's
# clock-to-output delay at the hold corner
set io_max [expr {0.2 * $clock_period}]
set io_min 40

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
