# Slow-corner timing of one unit

set build $::env(SYN_BUILD)
set unit $::env(SYN_UNIT)
set period 1876

# Read the slow-corner cells first so that reports are in picoseconds
foreach lib [concat $::env(SYN_STD_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $build/$unit.v
link_design $unit

# Constrain data pins against the one clock
create_clock -name clk -period $period [get_ports clk]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# Leave reset untimed because it is unbuffered before placement
if {[llength [get_ports -quiet rst_n]]} {
  set_false_path -from [get_ports rst_n]
}
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]

# Name a path end by its port, the net its register drives, or its macro pin
proc register_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  set instance [$pin instance]
  if {[string match "DFF*" [get_property $instance ref_name]]} {
    foreach output [get_pins -of_objects $instance -filter "direction == output"] {
      return [get_full_name [get_nets -of_objects $output]]
    }
  }
  return "[get_full_name $instance]/[get_property $pin name]"
}

# Report the worst paths in one line each, with the cells that drive each stage
puts "== worst paths"
foreach path_end [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
  set stages {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      lappend stages [regsub {_ASAP7_75t_R$} [get_property [$pin instance] ref_name] ""]
    }
  }
  puts [format "path %s %s %.0f %d %s" \
          [register_name [get_property $path_end startpoint]] \
          [register_name [get_property $path_end endpoint]] \
          [get_property $path_end slack] [llength $stages] [join $stages ","]]
}

# Summarize slack in picoseconds
puts "== slack"
puts [format "wns %.0f" [expr {[sta::worst_slack_cmd max] * 1e12}]]
puts [format "tns %.0f" [expr {[sta::total_negative_slack_cmd max] * 1e12}]]
puts "failing_endpoints [sta::endpoint_violation_count max]"

# Print the worst path in full
puts "== worst path detail"
report_checks -path_delay max -format full -fields {fanout} -digits 0
