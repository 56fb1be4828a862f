gw_ram_sp.sv
gw_fifo.sv
