// =============================================================================
// hep_env_pkg.sv : classes of the top-level testbench
// =============================================================================

package hep_env_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import hep_pkg::*;

  `include "hep_check.svh"
  `include "hep_tlp.svh"
  `include "hep_frame.svh"
  `include "hep_parse_model.svh"
  `include "hep_host_mem.svh"
  `include "hep_page_table.svh"
  `include "hep_pcie_bfm.svh"
  `include "hep_mac_bfm.svh"
  `include "hep_ref_model.svh"
  `include "hep_scoreboard.svh"
  `include "hep_rand_frame.svh"
  `include "hep_rand_config.svh"
  `include "hep_rand_events.svh"
  `include "hep_coverage.svh"
  `include "hep_env.svh"
  `include "hep_host_driver.svh"

endpackage
