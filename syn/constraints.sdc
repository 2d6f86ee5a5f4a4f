# Timing constraints of a unit at 533 MHz

set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# Clock arrival at the flops of the neighboring unit, which hang off the same tree. The
# earliest flop clock at BC was 33 ps in bvx_mc_pause (two buffer levels) and the latest at WC
# was 177 ps in bvx_msg_merge. The minimum is set below the earliest, so that every unit laid
# out clocks its flops no earlier than its neighbors assume, and the maximum above the latest
# for the larger units.
set insertion_min 30
set insertion_max 250

# Fastest clock-to-output delay of DFFHQNx1 at BC is 32 ps
set clock_to_output_min 30

# Allow a fifth of the cycle for logic and wire outside the unit on each side
set outside_max [expr {0.2 * $clock_period}]

# Inputs launch from a neighboring flop after its clock insertion
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set input_min [expr {$insertion_min + $clock_to_output_min}]
set_input_delay -clock clk -max [expr {$insertion_max + $outside_max}] $inputs
set_input_delay -clock clk -min $input_min $inputs

# Outputs are captured by a neighboring flop after its clock insertion. The minimum holds each
# output until the earliest arrival that the receiving unit assumes on its inputs, which
# checks its own hold against its own clock tree.
set_output_delay -clock clk -max [expr {$outside_max - $insertion_min}] [all_outputs]
set_output_delay -clock clk -min [expr {-$input_min}] [all_outputs]
