foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

# The reset port has no driving cell of its own and fans out to every control flop and,
# through the reset gating, to the handshake outputs. It is given a strong buffer, and
# its net is timed as a buffer tree below like every other net of high fanout.
set_driving_cell -lib_cell BUFx24_ASAP7_75t_R -pin Y [get_ports rst_n]

set report [open $::env(TIMING_REPORT) w]

# cells, area and macros (RAM and register-file macros)
set cells 0
set macros 0
set area 0.0
foreach cell [sta::network_leaf_instances] {
  set lib_cell [get_lib_cells -quiet -of_objects $cell]
  if {$lib_cell eq ""} {
    continue
  }
  incr cells
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match "fake*" [get_property $lib_cell name]]} {
    incr macros
  }
}
puts $report "cells $cells"
puts $report "area [format %.1f $area]"
puts $report "macros $macros"

# netlist as synthesized
puts $report "section unbuffered"
close $report
report_worst_slack -max -digits 1 >> $::env(TIMING_REPORT)
report_tns -digits 1 >> $::env(TIMING_REPORT)

# Yosys leaves nets of high fanout unbuffered, which the layout flow repairs. Each
# net of more than FANOUT_MAX loads is timed as a buffer tree of four loads per
# buffer: its driver sees TREE_ROOT_CAP and every load is reached TREE_LEVEL_DELAY
# later per tree level.
set fanout_max 16
set tree_root_cap 10.0
set tree_level_delay 50.0
set_max_fanout $fanout_max [current_design]
sta::with_output_to_variable fanout_report {
  report_check_types -max_fanout -violators
}
set trees 0
foreach line [split $fanout_report "\n"] {
  if {![regexp {^(\S+)\s+\d+\s+(\d+)\s+-?\d+ \(VIOLATED\)} $line -> pin_name fanout]} {
    continue
  }
  set driver [get_pins -quiet $pin_name]
  if {$driver ne ""} {
    set net [get_nets -of_objects $driver]
  } else {
    # a port's net carries the port's name
    set driver [get_ports -quiet $pin_name]
    if {$driver eq ""} {
      continue
    }
    set net [get_nets $pin_name]
  }
  set levels [expr {int(ceil(log($fanout / double($fanout_max)) / log(4.0)))}]
  set_load -subtract_pin_load $tree_root_cap $net
  set_assigned_delay -net -from $driver -to [sta::net_load_pins $net] \
    [expr {max($levels, 1) * $tree_level_delay}]
  incr trees
}

set report [open $::env(TIMING_REPORT) a]
puts $report "section buffered"
puts $report "trees $trees"
close $report
report_worst_slack -max -digits 1 >> $::env(TIMING_REPORT)
report_tns -digits 1 >> $::env(TIMING_REPORT)

# worst paths, one per endpoint
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1 \
  >> $::env(TIMING_REPORT)

# reset to the gated handshake outputs
set report [open $::env(TIMING_REPORT) a]
puts $report "section reset outputs"
close $report
report_checks -from [get_ports rst_n] -to [all_outputs] -path_delay max -fields {fanout} -digits 1 \
  >> $::env(TIMING_REPORT)
