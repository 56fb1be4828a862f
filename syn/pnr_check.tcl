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

# ports
foreach bterm [[ord::get_db_block] getBTerms] {
  set type [[$bterm getNet] getSigType]
  if { $type != "POWER" && $type != "GROUND" } {
    puts "CHECK port [$bterm getIoType] [$bterm getName]"
  }
}
