set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# The APB bridge, the AXI fabric and the neighbours of a layout unit run on the
# same clock, so every port gets a budget of a fifth of the period on the far side.
set io_max [expr {$clk_period * 0.2}]
set io_min 20

# The flops that drive an input sit on the same clock tree, so their launch is as late as
# the clock at the flops here. The input delays are taken from the clock pin of one of
# the unit's registers, which is the ideal clock before CTS and the built tree after it.
# A unit of RAM macros has a tree several hundred picoseconds deep, and an input delay
# from the ideal clock asks hold repair for a buffer chain on every data pin.
set in_min $io_min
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
set_output_delay -min $io_min -clock core_clock [all_outputs]
