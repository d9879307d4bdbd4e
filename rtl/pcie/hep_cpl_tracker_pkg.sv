// =============================================================================
// hep_cpl_tracker_pkg.sv : completion tracker tag state
// =============================================================================

package hep_cpl_tracker_pkg;
  import hep_pkg::*;

  localparam int CPL_BYTES_W = 10;
  localparam int CPL_PAIR_SLOTS = READ_LINES_MAX / 2;
  localparam int CPL_SLOT_W = $clog2(CPL_PAIR_SLOTS);

  typedef struct packed {
    logic                    allocated;
    logic                    expecting;
    logic                    started;
    logic                    done_sent;
    logic                    orphan;
    logic                    released;
    logic                    finishing;
    logic                    deferred;
    cpl_client_e             client;
    logic [FUNC_W-1:0]       func;
    logic [READ_LINES_W-1:0] lines;
    logic [CPL_BYTES_W-1:0]  total;
    logic [CPL_BYTES_W-1:0]  received;
    logic [6:0]              start_low;
    read_status_e            status;
  } cpl_tag_state_t;

endpackage
