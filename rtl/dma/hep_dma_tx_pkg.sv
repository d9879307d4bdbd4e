// =============================================================================
// hep_dma_tx_pkg.sv : TX DMA context types
// =============================================================================

package hep_dma_tx_pkg;
  import hep_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // A buffer of MAX_FRAME_BYTES spans at most four 4 KB pages, so a frame
  // needs at most four pins. Each context has four pin slots, and each slot
  // borrows a pin number of the translation unit while it is in use.
  localparam int PIN_SLOTS = 4;
  localparam int PIN_SLOT_W = 2;
  localparam int SLOT_COUNT_W = 3;
  localparam int TX_PORTS = 2;
  localparam int PORT_CTX = DMA_TX_CTX / TX_PORTS;
  localparam int PORT_LINES = CPL_TX_LINES / TX_PORTS;
  localparam int PORT_TAGS = CPL_TX_TAGS / TX_PORTS;
  localparam int READS_W = 7;
  localparam int OPEN_W = 7;
  localparam int LINES_USED_W = CPL_LINE_W + 1;
  localparam int TAGS_USED_W = 8;

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_ACTIVE,
    CTX_READY,
    CTX_STREAM
  } ctx_state_e;

  // ===========================================================================
  // Records
  // ===========================================================================

  // Descriptor waiting at a port's intake
  typedef struct packed {
    tx_desc_t            desc;
    logic [CPL_LINE_W:0] lines;
    logic [READS_W-1:0]  reads;
    logic [9:0]          mrrs;
    logic                bad;
  } intake_t;

  // Descriptor of a context
  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [FRAME_LEN_W-1:0]  length;
    logic                    port;
    logic [9:0]              mrrs;
    logic [5:0]              line_offset;
  } ctx_desc_t;

  // Progress of a context
  typedef struct packed {
    ctx_state_e              state;
    logic                    aborting;
    logic                    sched_busy;
    logic                    look_busy;
    logic                    armed;
    logic [SLOT_COUNT_W-1:0] look_slot;
    logic [SLOT_COUNT_W-1:0] read_slot;
    desc_status_e            status;
    logic [PAGE_SHIFT-1:0]   offset;
    logic [FRAME_LEN_W-1:0]  remaining;
    logic [FRAME_LEN_W-1:0]  read_left;
    logic [FRAME_LEN_W-1:0]  look_left;
    logic [CPL_LINE_W:0]     lines_left;
    logic [6:0]              tags;
    logic [TAG_INDEX_W-1:0]  first_tag;
    logic [TAG_INDEX_W-1:0]  last_tag;
  } ctx_progress_t;

  // Outcome of a descriptor
  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic                    count;
    counter_e                counter;
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [FRAME_LEN_W-1:0]  length;
    desc_status_e            status;
  } finish_rec_t;

endpackage
