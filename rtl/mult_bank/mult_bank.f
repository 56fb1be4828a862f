gw_mult_bank.sv
