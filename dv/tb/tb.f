+incdir+.
gw_tb_apb_if.sv
gw_tb_axi_if.sv
gw_tb_pkg.sv
tb_top.sv
