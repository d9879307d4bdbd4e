// =============================================================================
// hep_dma_tx_pkg.sv : TX DMA context types
// =============================================================================

package hep_dma_tx_pkg;
  import hep_pkg::*;

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_PIN_REQ,
    CTX_PIN_WAIT,
    CTX_READ,
    CTX_RELEASE,
    CTX_READY,
    CTX_STREAM
  } ctx_state_e;

  // Descriptor of a context
  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [FRAME_LEN_W-1:0]  length;
    logic                    port;
  } ctx_desc_t;

  // Progress of a context
  typedef struct packed {
    ctx_state_e             state;
    logic                   aborting;
    logic                   pinned;
    logic                   sched_busy;
    desc_status_e           status;
    logic [PAGE_SHIFT-1:0]  offset;
    logic [FRAME_LEN_W-1:0] remaining;
    logic [FRAME_LEN_W-1:0] page_left;
    logic [CPL_LINE_W:0]    lines_left;
    pin_handle_t            handle;
    logic [6:0]             outstanding;
    logic [3:0]             unaccepted;
    logic [6:0]             tags;
    logic [TAG_INDEX_W-1:0] first_tag;
    logic [TAG_INDEX_W-1:0] last_tag;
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
