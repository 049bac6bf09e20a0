`timescale 1ns / 1ps

// Testbench classes of the two-adapter top level.
package kd_tb_pkg;

  `include "tb_util.svh"
  `include "tb_flit.svh"
  `include "tb_lane.svh"
  `include "tb_apb.svh"
  `include "tb_axi.svh"
  `include "tb_stream.svh"
  `include "tb_ll.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"

endpackage
