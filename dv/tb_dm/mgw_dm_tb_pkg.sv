// Demapper testbench package

`include "mgw_defs.vh"
`include "mgw_dm_defs.vh"

package mgw_dm_tb_pkg;
  timeunit 1ps; timeprecision 1ps;

  `include "mgw_dm_tb_model.svh"
  `include "mgw_dm_tb_table.svh"
  `include "mgw_dm_tb_apb.svh"
  `include "mgw_dm_tb_source.svh"
  `include "mgw_dm_tb_env.svh"
  `include "mgw_rx_tests.svh"
  `include "mgw_dm_tb_tests.svh"
endpackage
