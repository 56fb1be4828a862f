+incdir+../../tb
+incdir+.
../../tb/gw_tb_apb_if.sv
../../tb/gw_tb_axi_if.sv
../../tb/gw_tb_pkg.sv
gw_nlu_tb_pkg.sv
tb_nlu_top.sv
