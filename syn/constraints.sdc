set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# The APB bridge, the AXI fabric and the neighbours of a layout unit run on the
# same clock, so every port gets a budget of a fifth of the period on the far side.
set io_max [expr {$clk_period * 0.2}]
set io_min 20

# The flops that drive an input sit on the same clock tree, so their launch is late by
# about the insertion delay that the tree adds at the capturing flops here (140 ps in the
# unit layouts). The minimum input delay carries that delay, because an ideal launch
# against a propagated capture asks hold repair for a buffer on every input path.
set in_min [expr {$io_min + 140}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $in_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
