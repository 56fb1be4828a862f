gw_acc_buf.sv
