read_db $::env(RESULTS_DIR)/6_final.odb

# corners
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# routing
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if { $type == "POWER" || $type == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "CHECK signal_nets $signal_nets"
puts "CHECK unrouted_nets $unrouted"

# timing per corner
foreach corner {WC BC} {
  puts "CHECK setup_ws $corner [sta::worst_slack -corner $corner -max]"
  puts "CHECK hold_ws $corner [sta::worst_slack -corner $corner -min]"
  puts "CHECK setup_tns $corner [sta::total_negative_slack -corner $corner -max]"
  puts "CHECK hold_tns $corner [sta::total_negative_slack -corner $corner -min]"
  report_checks -corner $corner -path_delay max -format end -group_path_count 1
  report_checks -corner $corner -path_delay min -format end -group_path_count 1
}

# port delays as the tool holds them, one line per port and bound
write_sdc -no_timestamp $::env(CHECK_SDC)

# size
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![$master isFiller] && ![$master isEndCap] && [$master getType] != "CORE_WELLTAP" } {
    incr cells
  }
}
puts "CHECK cells $cells"
puts "CHECK macros $macros"
set die [[ord::get_db_block] getDieArea]
puts "CHECK die_um [expr {[$die dx] / 1000.0}] [expr {[$die dy] / 1000.0}]"

# ports, with the worst hold and setup slack through each one
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
foreach bterm [[ord::get_db_block] getBTerms] {
  set type [[$bterm getNet] getSigType]
  if { $type == "POWER" || $type == "GROUND" } {
    continue
  }
  set name [$bterm getName]
  set direction [$bterm getIoType]
  puts "CHECK port $direction $name"
  set port [get_ports $name]
  if { [llength $port] != 1 || $name in $clock_ports } {
    continue
  }
  foreach corner {WC BC} {
    set slacks {}
    foreach bound {min max} {
      if { $direction == "INPUT" } {
        set ends [find_timing_paths -from $port -path_delay $bound -corner $corner]
      } else {
        set ends [find_timing_paths -to $port -path_delay $bound -corner $corner]
      }
      if { [llength $ends] == 0 } {
        lappend slacks none
      } else {
        lappend slacks [get_property [lindex $ends 0] slack]
      }
    }
    puts "CHECK port_slack $corner $name [lindex $slacks 0] [lindex $slacks 1]"
  }
}
