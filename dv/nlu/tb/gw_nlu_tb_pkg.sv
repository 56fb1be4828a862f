package gw_nlu_tb_pkg;
  import gw_tb_pkg::*;

  typedef class gw_nlu_tb_directed;

  `include "gw_nlu_tb_desc.svh"
  `include "gw_nlu_tb_coverage.svh"
  `include "gw_nlu_tb_stim.svh"
  `include "gw_nlu_tb_perf.svh"
  `include "gw_nlu_tb_rand_desc.svh"
  `include "gw_nlu_tb_rand_seq.svh"
  `include "gw_nlu_tb_env.svh"
  `include "gw_nlu_tb_directed.svh"

endpackage
