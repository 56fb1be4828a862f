+incdir+.
gw_tb_apb_if.sv
gw_tb_axi_if.sv
gw_tb_pkg.sv
gw_tb_perf_monitor.sv
tb_top.sv
