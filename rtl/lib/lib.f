gw_ram_sp.sv
gw_fifo.sv
gw_ram_rf.sv
