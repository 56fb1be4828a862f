gw_act_buf_pkg.sv
gw_act_buf_plan.sv
gw_act_buf_store.sv
gw_act_buf_line.sv
gw_act_buf_issue.sv
gw_act_buf.sv
