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
  localparam int OPEN_W = 7;

  // Frame buffer of each port, in chunks of four lines
  localparam int FBUF_BYTES = 32768;
  localparam int CHUNK_LINES = 4;
  localparam int CHUNK_BYTES = CHUNK_LINES * LINE_BYTES;
  localparam int FBUF_CHUNKS = FBUF_BYTES / CHUNK_BYTES;
  localparam int CHUNK_W = $clog2(FBUF_CHUNKS);
  localparam int CHUNK_COUNT_W = CHUNK_W + 1;
  localparam int FBUF_LINE_W = CHUNK_W + 2;
  localparam int SPAN_LINE_W = 8;
  localparam int SPAN_CHUNK_W = 6;

  // Chunks that a ring's frames may hold behind a first frame not yet whole
  localparam int RING_CAP = 48;

  // Chunk map of a context, eight chunk numbers a word
  localparam int MAP_WORD_CHUNKS = 8;
  localparam int MAP_WORD_W = SPAN_CHUNK_W - $clog2(MAP_WORD_CHUNKS);

  typedef logic [MAP_WORD_CHUNKS-1:0][CHUNK_W-1:0] map_word_t;

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_ACTIVE,
    CTX_READY
  } ctx_state_e;

  // ===========================================================================
  // Records
  // ===========================================================================

  // Descriptor waiting at a port's intake
  typedef struct packed {
    tx_desc_t                 desc;
    logic [CHUNK_COUNT_W-1:0] chunks;
    logic [9:0]               mrrs;
    logic                     bad;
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
    logic [CHUNK_W-1:0]      record;
  } ctx_desc_t;

  // Progress of a context
  typedef struct packed {
    ctx_state_e              state;
    logic                    aborting;
    logic                    sched_busy;
    logic                    look_busy;
    logic                    armed;
    logic                    building;
    logic [SLOT_COUNT_W-1:0] look_slot;
    logic [SLOT_COUNT_W-1:0] read_slot;
    desc_status_e            status;
    logic [PAGE_SHIFT-1:0]   offset;
    logic [FRAME_LEN_W-1:0]  remaining;
    logic [FRAME_LEN_W-1:0]  read_left;
    logic [FRAME_LEN_W-1:0]  look_left;
    logic [SPAN_LINE_W-1:0]  span_line;
    logic [OPEN_W-1:0]       moving;
  } ctx_progress_t;

  // Frame held in a port's frame buffer, named by its first chunk
  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [FRAME_LEN_W-1:0]  length;
    logic [5:0]              line_offset;
    desc_status_e            status;
    logic                    count;
  } frame_rec_t;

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
