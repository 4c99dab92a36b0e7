// Top-level testbench package

`include "mgw_defs.vh"

package mgw_tb_pkg;
  timeunit 1ps; timeprecision 1ps;

  `include "mgw_tb_model.svh"
  `include "mgw_tb_cfg.svh"
  `include "mgw_tb_gf.svh"
  `include "mgw_tb_frame.svh"
  `include "mgw_tb_source.svh"
  `include "mgw_tb_sink.svh"
  `include "mgw_tb_apb.svh"
  `include "mgw_tb_cov.svh"
  `include "mgw_tb_sched_model.svh"
  `include "mgw_tb_env.svh"
  `include "mgw_tb_enc.svh"
  `include "mgw_tb_sc.svh"
  `include "mgw_tb_sc_tests.svh"
  `include "mgw_tb_mode_tests.svh"
  `include "mgw_tb_tests.svh"
  `include "mgw_tb_enc_tests.svh"
  `include "mgw_tb_datapath_tests.svh"
  `include "mgw_tb_store_tests.svh"
  `include "mgw_tb_control_tests.svh"
  `include "mgw_tb_spec_tests.svh"
  `include "mgw_tb_iter6_tests.svh"
  `include "mgw_tb_reset_tests.svh"
endpackage
