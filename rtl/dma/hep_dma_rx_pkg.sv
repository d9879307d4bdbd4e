// =============================================================================
// hep_dma_rx_pkg.sv : RX DMA context types
// =============================================================================

package hep_dma_rx_pkg;
  import hep_pkg::*;

  localparam int unsigned CTX_TLPS_MAX = 4;
  localparam int unsigned TLP_COUNT_W = $clog2(CTX_TLPS_MAX + 1);

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_DESC_REQ,
    CTX_DESC_WAIT,
    CTX_PIN_REQ,
    CTX_PIN_WAIT,
    CTX_ISSUE,
    CTX_RELEASE,
    CTX_FINISH
  } ctx_state_e;

  // Frame and descriptor of a context
  typedef struct packed {
    logic [FUNC_W-1:0]        func;
    logic [LOCAL_QUEUE_W-1:0] local_queue;
    logic                     port;
    logic [PKT_BLOCK_W-1:0]   block;
    logic [FRAME_LEN_W-1:0]   length;
    logic [RING_W-1:0]        ring;
    logic [RING_INDEX_W-1:0]  index;
  } ctx_frame_t;

  // Progress of a context
  typedef struct packed {
    ctx_state_e             state;
    logic                   aborting;
    logic                   pinned;
    logic                   sched_busy;
    logic [PAGE_SHIFT-1:0]  offset;
    logic [FRAME_LEN_W-1:0] remaining;
    logic [FRAME_LEN_W-1:0] page_left;
    logic [FRAME_LEN_W-1:0] written;
    logic [1:0]             prefetch_count;
    logic                   prefetch_step;
    logic                   page_step;
    pin_handle_t            handle;
    logic [TLP_COUNT_W-1:0] accept_pending;
    logic [TLP_COUNT_W-1:0] send_pending;
    counter_e               finish_counter;
    logic                   finish_has_desc;
    desc_status_e           finish_status;
  } ctx_progress_t;

  // Outcome of a frame
  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    counter_e                counter;
    logic                    has_desc;
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [FRAME_LEN_W-1:0]  length;
    desc_status_e            status;
  } finish_rec_t;

endpackage
