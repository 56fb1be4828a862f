gw_ram_sp.sv
