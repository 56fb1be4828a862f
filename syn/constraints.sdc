set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# The APB bridge, the AXI fabric and the neighbours of a layout unit run on the
# same clock, so every port gets a budget of a fifth of the period on the far side.
# Every input is held 20 ps past the edge by its driver, so every output must hold
# its data that long, and its minimum delay is the negative of the same budget.
set io_max [expr {$clk_period * 0.2}]
set hold_budget 20

# The flops that drive an input sit on the same clock tree, so their launch is as late as
# the clock at the flops here. The input delays are taken from the clock pin of one of
# the unit's registers, which is the ideal clock before CTS and the built tree after it.
# A unit of RAM macros has a tree several hundred picoseconds deep, and an input delay
# from the ideal clock asks hold repair for a buffer chain on every data pin.
set in_min $hold_budget
set out_min [expr {-$hold_budget}]
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set inputs [all_inputs -no_clocks]
if {$reference eq ""} {
  set_input_delay -max $io_max -clock core_clock $inputs
  set_input_delay -min $in_min -clock core_clock $inputs
} else {
  set_input_delay -max $io_max -clock core_clock -reference_pin $reference $inputs
  set_input_delay -min $in_min -clock core_clock -reference_pin $reference $inputs
}
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]
