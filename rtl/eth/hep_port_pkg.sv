// =============================================================================
// hep_port_pkg.sv : records shared by the port's blocks
// =============================================================================

package hep_port_pkg;

  import hep_pkg::*;

  localparam int FRAME_BLOCKS_W = 6;
  localparam int PB_COUNT_W = PKT_BLOCK_W + 1;
  localparam int PB_CAP_RESET = PKT_BLOCKS;
  localparam int MAX_FRAME_BEATS = MAX_FRAME_BYTES / BEAT_BYTES;
  localparam int BEAT_COUNT_W = 8;

  // Frame as it leaves MAC RX
  typedef struct packed {
    logic [PKT_BLOCK_W-1:0]    first_block;
    logic [FRAME_LEN_W-1:0]    length;
    logic [FRAME_BLOCKS_W-1:0] blocks;
    logic                      mac_error;
    logic                      overflow;
  } frame_record_t;

  // Forwarded frame waiting for read-out
  typedef struct packed {
    logic [PKT_BLOCK_W-1:0] first_block;
    logic [FRAME_LEN_W-1:0] length;
  } forward_job_t;

endpackage
