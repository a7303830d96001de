// Testbench classes of the node

`include "chx_defines.vh"

package chx_tb_pkg;
  `include "chx_flit.svh"
  `include "chx_cfg.svh"
  `include "chx_check.svh"
  `include "chx_fabric.svh"
  `include "chx_agent.svh"
  `include "chx_cluster.svh"
  `include "chx_io_agent.svh"
  `include "chx_axi_mem.svh"
  `include "chx_monitor.svh"
  `include "chx_env.svh"
  `include "chx_apb_driver.svh"
  `include "chx_gen.svh"
  `include "chx_tests.svh"
endpackage
