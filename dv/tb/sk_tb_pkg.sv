// ---------------------------------------------------------------------------
// sk_tb_pkg.sv : classes of the top-level testbench
// ---------------------------------------------------------------------------
package sk_tb_pkg;

  `include "sk_report.svh"
  `include "sk_reg.svh"
  `include "sk_mem_map.svh"
  `include "sk_layer.svh"
  `include "sk_sparse_layer.svh"
  `include "sk_write_check.svh"
  `include "sk_axi_mem.svh"
  `include "sk_axil_drv.svh"
  `include "sk_scoreboard.svh"
  `include "sk_fault.svh"
  `include "sk_env.svh"
  `include "sk_tests_mut.svh"
  typedef class sk_campaign;
  `include "sk_tests_one.svh"
  `include "sk_tests_layers.svh"
  `include "sk_tests.svh"
  `include "sk_campaign.svh"

endpackage
