gw_seq.sv
