gw_fifo_chk.sv
