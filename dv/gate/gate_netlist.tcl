yosys -import

# cells with their liberty functions, macros as black boxes
foreach lib $::env(GATE_LIBS) {
  if { ![string match *fakeram* $lib] } {
    read_liberty -ignore_miss_func $lib
  }
}
read_verilog -lib $::env(GATE_DIR)/fakeram7_256x256.v $::env(GATE_DIR)/fakeram7_64x256.v
read_verilog $::env(GATE_NETLIST)

hierarchy -check -top gw_top
flatten
opt_clean -purge
check -assert
stat
write_verilog -noattr $::env(GATE_OUT)
