package gw_tb_pkg;

  typedef class gw_tb_directed;

  `include "gw_tb_log.svh"
  `include "gw_tb_rng.svh"
  `include "gw_tb_mem.svh"
  `include "gw_tb_scoreboard.svh"
  `include "gw_tb_stim.svh"
  `include "gw_tb_coverage.svh"
  `include "gw_tb_apb_driver.svh"
  `include "gw_tb_axi_memory.svh"
  `include "gw_tb_axi_monitor.svh"
  `include "gw_tb_layer.svh"
  `include "gw_tb_rand_layer.svh"
  `include "gw_tb_rand_seq.svh"
  `include "gw_tb_env.svh"
  `include "gw_tb_directed.svh"

endpackage
