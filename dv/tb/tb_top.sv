module tb_top;
  import gw_tb_pkg::*;

  logic clk;

  gw_tb_apb_if apb (.clk(clk));
  gw_tb_axi_if axi (
      .clk  (clk),
      .rst_n(apb.rst_n)
  );

  gw_top dut (
      `include "gw_tb_ports.svh"
  );

  gw_tb_env env;

  gw_tb_perf_monitor u_perf_monitor (.clk(clk));

  `include "gw_tb_start.svh"
endmodule
