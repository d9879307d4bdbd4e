// =============================================================================
// hep_irq_pkg.sv : interrupt unit vector numbering and moderation fields
// =============================================================================

package hep_irq_pkg;
  import hep_pkg::*;

  // PF vectors take entries 0 to 31, VF n takes 32 + (n - 1) * 8 onwards
  localparam int ENTRIES = PF_VECTORS + NUM_VF * VF_VECTORS;
  localparam int INDEX_W = $clog2(ENTRIES);

  // ===========================================================================
  // Moderation
  // ===========================================================================

  localparam int MOD_INTERVAL_W = 10;
  localparam int MOD_THRESHOLD_W = 8;
  localparam int MOD_TICK_CYCLES = 450;
  localparam int MOD_TIME_W = MOD_INTERVAL_W + 1;
  localparam int MOD_THRESHOLD_LSB = 16;

  typedef struct packed {
    logic [MOD_THRESHOLD_W-1:0] threshold;
    logic [MOD_INTERVAL_W-1:0]  interval;
  } mod_setting_t;

endpackage
