module tb_nlu_top;
  import gw_tb_pkg::*;
  import gw_nlu_tb_pkg::*;

  logic clk;

  gw_tb_apb_if apb (.clk(clk));
  gw_tb_axi_if axi (
      .clk  (clk),
      .rst_n(apb.rst_n)
  );

  gw_nlu_top dut (
      `include "gw_tb_ports.svh"
  );

  gw_nlu_tb_env env;

  `include "gw_tb_start.svh"
endmodule
