package stn_tb_pkg;
  import stn_pkg::*;
  import stn_model_pkg::*;

  `include "stn_tb_report.svh"
  `include "stn_tb_windows.svh"
  `include "stn_tb_axi_mem.svh"
  `include "stn_tb_axil_host.svh"
  `include "stn_tb_job.svh"
  `include "stn_tb_expect.svh"
  `include "stn_tb_scoreboard.svh"
  `include "stn_tb_env.svh"
  `include "stn_tb_stop_tests.svh"
  `include "stn_tb_cycles_tests.svh"
  `include "stn_tb_tests.svh"
  `include "stn_tb_feature_tests.svh"
  `include "stn_tb_cover_tests.svh"
  `include "stn_tb_gls_tests.svh"
  `include "stn_tb_edge_tests.svh"
  `include "stn_tb_spec_tests.svh"
  `include "stn_tb_limit_tests.svh"
  `include "stn_tb_reset_tests.svh"
  `include "stn_tb_host_tests.svh"
  `include "stn_tb_error_tests.svh"
  `include "stn_tb_perf_tests.svh"

endpackage
