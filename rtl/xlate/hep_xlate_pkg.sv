// =============================================================================
// hep_xlate_pkg.sv : internal types of the translation unit
// =============================================================================

package hep_xlate_pkg;

  import hep_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Page numbers are kept below the largest walk range (3 levels, 2^39 bytes)
  localparam int XL_VPN_W = PT_LEVELS_MAX * PT_INDEX_W;
  localparam int XL_PPN_W = PHYS_ADDR_W - PAGE_SHIFT;
  localparam int XL_BOUND_W = XL_VPN_W + 1;
  localparam int XL_IOVA_TOP = PAGE_SHIFT + XL_VPN_W;
  localparam int XL_LEVEL_W = 2;
  localparam int XL_CLIENT_W = 2;
  localparam int XL_CTXS = 1 << XL_CTX_W;

  // Pin slots of a client in a pin table of pin_ctxs columns, and where they
  // start in the flat slot vectors
  function automatic int client_pins(int client, int pin_ctxs);
    int pins;
    pins = (client == int'(XL_CLIENT_DMA_TX)) ? XL_TX_PIN_IDS : XL_PIN_IDS;
    return (pins < pin_ctxs) ? pins : pin_ctxs;
  endfunction

  function automatic int pin_base(int client, int pin_ctxs);
    int base;
    base = 0;
    for (int c = 0; c < client; c++) base += client_pins(c, pin_ctxs);
    return base;
  endfunction

  localparam int XL_PIN_SLOTS = pin_base(NUM_XL_CLIENTS, XL_CTXS);
  localparam int XL_WALKER_W = 4;
  localparam int XL_WALKER_CNT_W = XL_WALKER_W + 1;
  localparam int XL_WAITERS = 32;
  localparam int XL_WAITER_CNT_W = 6;
  localparam int XL_PREFETCH_DEPTH = 16;
  localparam int XL_INFLIGHT_W = 2;
  localparam int XL_WC_PREFIX_W = 2 * PT_INDEX_W;
  localparam int XL_CMDS = 8;
  localparam int XL_CMD_W = 3;
  localparam int XL_CMD_CNT_W = 4;
  localparam int XL_FAULT_DEPTH = 8;
  localparam int XL_FAULT_CNT_W = 4;

  localparam logic [XL_BOUND_W-1:0] XL_BOUND_MAX = XL_BOUND_W'(1) << XL_VPN_W;

  // ===========================================================================
  // IOTLB entry
  // ===========================================================================

  typedef struct packed {
    logic                valid;
    logic [FUNC_W-1:0]   func;
    logic [XL_GEN_W-1:0] gen;
    page_size_e          size;
    logic [XL_VPN_W-1:0] vpn;
    logic                read;
    logic                write;
    logic [XL_PPN_W-1:0] ppn;
  } tlb_entry_t;

  localparam int XL_ENTRY_W = $bits(tlb_entry_t);

  // ===========================================================================
  // Invalidation commands
  // ===========================================================================

  typedef enum logic [1:0] {
    INV_PAGE  = 2'd0,
    INV_RANGE = 2'd1,
    INV_FUNC  = 2'd2
  } inv_scope_e;

  // Command as queued by the INV_RECORD write
  typedef struct packed {
    logic [FUNC_W-1:0]     func;
    inv_scope_e            scope;
    logic [31:0]           cookie;
    logic [IOVA_W-1:0]     page;
    logic [XL_BOUND_W-1:0] first;
    logic [XL_BOUND_W-1:0] limit;
    logic [ADDR_W-1:0]     record;
  } inv_cmd_t;

  // Command as it travels the lookup pipeline
  typedef struct packed {
    logic [XL_CMD_W-1:0]   cmd;
    logic [FUNC_W-1:0]     func;
    inv_scope_e            scope;
    logic [IOVA_W-1:0]     page;
    logic [XL_BOUND_W-1:0] first;
    logic [XL_BOUND_W-1:0] limit;
  } inval_t;

  // Effect of a command or a function reset on walkers and the walk cache
  typedef struct packed {
    logic [FUNC_W-1:0]   func;
    logic                page_only;
    logic [XL_VPN_W-1:0] vpn;
  } kill_t;

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  typedef enum logic [2:0] {
    OP_LOOKUP  = 3'd0,
    OP_DELIVER = 3'd1,
    OP_FILL    = 3'd2,
    OP_INVAL   = 3'd3,
    OP_RAISE   = 3'd4,
    OP_SCRUB   = 3'd5
  } pipe_kind_e;

  // Lookup held by a waiter, replayed or delivered with a fault status
  typedef struct packed {
    logic [XL_CLIENT_W-1:0] client;
    xlate_req_t             req;
    xlate_status_e          status;
  } replay_t;

  // Leaf of a finished walk, filled into the set of the page that missed
  typedef struct packed {
    logic [XL_WALKER_W-1:0] walker;
    logic [FUNC_W-1:0]      func;
    logic [XL_VPN_W-1:0]    vpn;
    page_size_e             size;
    logic                   read;
    logic                   write;
    logic [XL_PPN_W-1:0]    ppn;
  } fill_t;

  typedef struct packed {
    pipe_kind_e             kind;
    logic [XL_CLIENT_W-1:0] client;
    xlate_req_t             req;
    xlate_status_e          status;
    logic [XL_SET_W-1:0]    set;
    logic [XL_WALKER_W-1:0] walker;
    page_size_e             size;
    logic                   read;
    logic                   write;
    logic [XL_PPN_W-1:0]    ppn;
    logic [XL_CMD_W-1:0]    cmd;
    inv_scope_e             scope;
    logic [XL_BOUND_W-1:0]  first;
    logic [XL_BOUND_W-1:0]  limit;
  } pipe_op_t;

  // Pin held by one context of one client
  typedef struct packed {
    logic [FUNC_W-1:0]   func;
    logic [XL_VPN_W-1:0] vpn;
    page_size_e          size;
    pin_handle_t         handle;
  } pin_entry_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Per-function settings, read by indexing a copy padded to every value of
  // the function number. Numbers above the last VF read the entry of
  // function 0, as no function owns them.
  localparam int XL_FUNC_SLOTS = 1 << FUNC_W;

  function automatic logic flag_of(logic [NUM_FUNC-1:0] flags, logic [FUNC_W-1:0] func);
    logic [XL_FUNC_SLOTS-1:0] padded;
    padded = {{(XL_FUNC_SLOTS - NUM_FUNC) {flags[0]}}, flags};
    return padded[func];
  endfunction

  function automatic logic [XL_GEN_W-1:0] gen_of(logic [NUM_FUNC-1:0][XL_GEN_W-1:0] gens,
                                                 logic [FUNC_W-1:0] func);
    logic [XL_FUNC_SLOTS-1:0][XL_GEN_W-1:0] padded;
    padded = {{(XL_FUNC_SLOTS - NUM_FUNC) {gens[0]}}, gens};
    return padded[func];
  endfunction

  function automatic logic [XL_LEVEL_W-1:0] levels_of(logic [NUM_FUNC-1:0][XL_LEVEL_W-1:0] levels,
                                                      logic [FUNC_W-1:0] func);
    logic [XL_FUNC_SLOTS-1:0][XL_LEVEL_W-1:0] padded;
    padded = {{(XL_FUNC_SLOTS - NUM_FUNC) {levels[0]}}, levels};
    return padded[func];
  endfunction

  function automatic logic [XL_PPN_W-1:0] root_of(logic [NUM_FUNC-1:0][XL_PPN_W-1:0] roots,
                                                  logic [FUNC_W-1:0] func);
    logic [XL_FUNC_SLOTS-1:0][XL_PPN_W-1:0] padded;
    padded = {{(XL_FUNC_SLOTS - NUM_FUNC) {roots[0]}}, roots};
    return padded[func];
  endfunction

  // Set index: the 27-bit 4 KB page number folded into bytes, XORed with the
  // function. A large page is reached through the set of the 4 KB page that
  // missed, so its 4 KB pages spread over many sets.
  function automatic logic [XL_SET_W-1:0] set_hash(logic [FUNC_W-1:0] func,
                                                   logic [XL_VPN_W-1:0] vpn);
    return vpn[7:0] ^ vpn[15:8] ^ vpn[23:16] ^ {5'd0, vpn[26:24]} ^ {1'b0, func};
  endfunction

  // Page number bits below the page size
  function automatic logic [XL_VPN_W-1:0] size_mask(page_size_e size);
    case (size)
      PAGE_2M: return XL_VPN_W'((1 << PT_INDEX_W) - 1);
      PAGE_1G: return XL_VPN_W'((1 << (2 * PT_INDEX_W)) - 1);
      default: return '0;
    endcase
  endfunction

endpackage
