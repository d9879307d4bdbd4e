// =============================================================================
// hep_pkg.sv : shared widths, structs and register map
// =============================================================================

package hep_pkg;

  // ===========================================================================
  // Functions, queues, rings
  // ===========================================================================

  localparam int NUM_VF          = 64;
  localparam int NUM_FUNC        = NUM_VF + 1;
  localparam int FUNC_W          = 7;
  localparam int PF_FUNC         = 0;

  localparam int NUM_QUEUE_PAIRS = 128;
  localparam int QUEUE_W         = 7;
  localparam int NUM_RINGS       = 2 * NUM_QUEUE_PAIRS;
  localparam int RING_W          = 8;
  localparam int LOCAL_QUEUES    = 8;
  localparam int LOCAL_QUEUE_W   = 3;
  localparam int RING_INDEX_W    = 12;
  localparam int RING_SIZE_LOG_MIN = 3;
  localparam int RING_SIZE_LOG_MAX = 12;

  localparam int PF_VECTORS      = 32;
  localparam int VF_VECTORS      = 8;
  localparam int VECTOR_W        = 5;

  // ===========================================================================
  // Datapath
  // ===========================================================================

  localparam int DATA_W          = 512;
  localparam int BEAT_BYTES      = DATA_W / 8;
  localparam int BEAT_DW         = DATA_W / 32;
  localparam int DW_INDEX_W      = 4;
  localparam int ADDR_W          = 64;
  localparam int PHYS_ADDR_W     = 52;
  localparam int BYTE_COUNT_W    = 13;
  localparam int FRAME_LEN_W     = 14;
  localparam int MAX_FRAME_BYTES = 9728;
  localparam int MIN_FRAME_BYTES = 60;
  localparam int LINE_BYTES      = 64;
  localparam int PAGE_SHIFT      = 12;
  localparam int PAGE_BYTES      = 4096;
  localparam int MPS_BYTES_MAX   = 256;
  localparam int MRRS_BYTES_MAX  = 512;

  // ===========================================================================
  // PCIe
  // ===========================================================================

  localparam int TAG_W           = 8;
  localparam int NUM_TAGS        = 128;
  localparam int TAG_INDEX_W     = 7;
  localparam int NP_REQ_MAX      = 8;
  localparam int REQ_ID_W        = 16;
  localparam int HDR_CREDIT_W    = 8;
  localparam int DATA_CREDIT_W   = 12;

  localparam logic [15:0] PF_DEVICE_ID_DEFAULT = 16'h0100;
  localparam logic [15:0] VF_DEVICE_ID_DEFAULT = 16'h0101;
  localparam logic [15:0] VENDOR_ID_DEFAULT    = 16'hABCD;

  // TLP fmt/type byte (byte 0 of the header)
  typedef enum logic [7:0] {
    TLP_MRD32  = 8'h00,
    TLP_MRD64  = 8'h20,
    TLP_MWR32  = 8'h40,
    TLP_MWR64  = 8'h60,
    TLP_CFGRD0 = 8'h04,
    TLP_CFGWR0 = 8'h44,
    TLP_CFGRD1 = 8'h05,
    TLP_CFGWR1 = 8'h45,
    TLP_CPL    = 8'h0A,
    TLP_CPLD   = 8'h4A,
    TLP_MSG    = 8'h30,
    TLP_MSGD   = 8'h70
  } tlp_fmt_type_e;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } cpl_status_e;

  typedef enum logic [7:0] {
    MSG_ERR_COR      = 8'h30,
    MSG_ERR_NONFATAL = 8'h31,
    MSG_ERR_FATAL    = 8'h33
  } msg_code_e;

  // One beat of the PCIe transaction-layer stream, either direction
  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic                  sop;
    logic                  eop;
    logic [DW_INDEX_W-1:0] eop_dw;
  } tlp_beat_t;

  // Cumulative credit limits advertised by the link partner
  typedef struct packed {
    logic [HDR_CREDIT_W-1:0]  ph;
    logic [DATA_CREDIT_W-1:0] pd;
    logic [HDR_CREDIT_W-1:0]  nph;
    logic [DATA_CREDIT_W-1:0] npd;
    logic [HDR_CREDIT_W-1:0]  cplh;
    logic [DATA_CREDIT_W-1:0] cpld;
    logic                     ph_inf;
    logic                     pd_inf;
    logic                     nph_inf;
    logic                     npd_inf;
    logic                     cplh_inf;
    logic                     cpld_inf;
  } tx_credit_limit_t;

  // ===========================================================================
  // Egress request (every TLP source to hep_tlp_tx)
  // ===========================================================================

  typedef enum logic [2:0] {
    EG_MEM_RD = 3'd0,
    EG_MEM_WR = 3'd1,
    EG_CPL    = 3'd2,
    EG_CPL_D  = 3'd3,
    EG_MSG    = 3'd4
  } egress_kind_e;

  typedef struct packed {
    egress_kind_e            kind;
    logic [FUNC_W-1:0]       func;
    logic [TAG_W-1:0]        tag;
    logic [ADDR_W-1:0]       addr;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [REQ_ID_W-1:0]     cpl_requester_id;
    cpl_status_e             cpl_status;
    logic [11:0]             cpl_byte_count;
    logic [6:0]              cpl_lower_addr;
    logic [2:0]              cpl_tc;
    logic [2:0]              cpl_attr;
    msg_code_e               msg_code;
  } egress_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
  } egress_data_t;

  // One port per source and TLP class, so a class waits only for its own
  // credits
  typedef enum logic [3:0] {
    EG_SRC_RX_CPL       = 4'd0,
    EG_SRC_CFG_CPL      = 4'd1,
    EG_SRC_MMIO         = 4'd2,
    EG_SRC_QMGR_WB      = 4'd3,
    EG_SRC_DMA_RX       = 4'd4,
    EG_SRC_DMA_TX       = 4'd5,
    EG_SRC_XLATE_WALK   = 4'd6,
    EG_SRC_IRQ          = 4'd7,
    EG_SRC_CFG_MSG      = 4'd8,
    EG_SRC_QMGR_RD      = 4'd9,
    EG_SRC_XLATE_RECORD = 4'd10
  } egress_src_e;

  localparam int NUM_EGRESS_SRC = 11;

  // ===========================================================================
  // Ingress decode (hep_tlp_rx to cfg, mmio, cpl tracker)
  // ===========================================================================

  typedef struct packed {
    logic [REQ_ID_W-1:0] requester_id;
    logic [TAG_W-1:0]    tag;
    logic [2:0]          tc;
    logic [2:0]          attr;
  } req_info_t;

  typedef struct packed {
    logic                write;
    logic [FUNC_W-1:0]   func;
    logic [7:0]          bus;
    logic [9:0]          dword;
    logic [3:0]          byte_enable;
    logic [31:0]         wdata;
    req_info_t           info;
  } cfg_req_t;

  typedef struct packed {
    logic                write;
    logic [FUNC_W-1:0]   func;
    logic                vf_bar;
    logic [19:0]         offset;
    logic [1:0]          length_dw;
    logic [7:0]          byte_enable;
    logic [63:0]         wdata;
    req_info_t           info;
  } mem_req_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    cpl_status_e         status;
    logic                poisoned;
    logic [11:0]         byte_count;
    logic [6:0]          lower_addr;
    logic [9:0]          length_dw;
    logic [REQ_ID_W-1:0] requester_id;
  } cpl_hdr_t;

  // ===========================================================================
  // Errors reported to the AER logic
  // ===========================================================================

  typedef enum logic [3:0] {
    ERR_NONE           = 4'd0,
    ERR_MALFORMED      = 4'd1,
    ERR_UNSUPPORTED    = 4'd2,
    ERR_POISONED       = 4'd3,
    ERR_UNEXPECTED_CPL = 4'd4,
    ERR_CPL_TIMEOUT    = 4'd5,
    ERR_COMPLETER_ABORT = 4'd6
  } err_kind_e;

  typedef struct packed {
    err_kind_e         kind;
    logic [FUNC_W-1:0] func;
    logic [127:0]      header;
  } err_event_t;

  // ===========================================================================
  // Register bus (hep_mmio to every unit owning registers)
  // ===========================================================================

  typedef enum logic [3:0] {
    REG_TGT_MMIO     = 4'd0,
    REG_TGT_XLATE    = 4'd1,
    REG_TGT_QMGR     = 4'd2,
    REG_TGT_IRQ      = 4'd3,
    REG_TGT_FLOW     = 4'd4,
    REG_TGT_CLASSIFY = 4'd5,
    REG_TGT_ACL      = 4'd6,
    REG_TGT_STATS    = 4'd7,
    REG_TGT_CPL      = 4'd8,
    REG_TGT_DMA_RX   = 4'd9,
    REG_TGT_DMA_TX   = 4'd10,
    REG_TGT_PORT0    = 4'd11,
    REG_TGT_PORT1    = 4'd12
  } reg_target_e;

  localparam int NUM_REG_TARGETS    = 13;
  localparam int REG_READ_MAX_CYCLES = 16;

  typedef struct packed {
    logic              write;
    logic [FUNC_W-1:0] func;
    logic              vf_bar;
    logic [19:0]       offset;
    logic [7:0]        byte_enable;
    logic [63:0]       wdata;
  } reg_req_t;

  typedef struct packed {
    logic [63:0] rdata;
  } reg_rsp_t;

  // PF BAR0 regions (1 MB), offset bits [19:16] select the region
  localparam int PF_BAR0_SIZE_LOG = 20;
  localparam logic [19:0] PF_GLOBAL_BASE    = 20'h0_0000;
  localparam logic [19:0] PF_MAILBOX_BASE   = 20'h0_8000;
  localparam logic [19:0] PF_XLATE_BASE     = 20'h1_0000;
  localparam logic [19:0] PF_INVAL_BASE     = 20'h1_8000;
  localparam logic [19:0] PF_QMGR_BASE      = 20'h2_0000;
  localparam logic [19:0] PF_QMAP_BASE      = 20'h2_4000;
  localparam logic [19:0] PF_FAULTQ_BASE    = 20'h3_0000;
  localparam logic [19:0] PF_IRQ_MOD_BASE   = 20'h3_1000;
  localparam logic [19:0] PF_FLOW_BASE      = 20'h4_0000;
  localparam logic [19:0] PF_INSTMAP_BASE   = 20'h5_0000;
  localparam logic [19:0] PF_DEFACT_BASE    = 20'h6_0000;
  localparam logic [19:0] PF_ACL_BASE       = 20'h7_0000;
  localparam logic [19:0] PF_STATS_BASE     = 20'h8_0000;
  localparam logic [19:0] PF_CPL_BASE       = 20'h9_0000;
  localparam logic [19:0] PF_DMA_RX_BASE    = 20'h9_4000;
  localparam logic [19:0] PF_DMA_TX_BASE    = 20'h9_8000;
  localparam logic [19:0] PF_PORT0_BASE     = 20'hA_0000;
  localparam logic [19:0] PF_PORT1_BASE     = 20'hA_8000;
  localparam logic [19:0] PF_MSIX_TABLE     = 20'hF_0000;
  localparam logic [19:0] PF_MSIX_PBA       = 20'hF_8000;

  // VF BAR0 (8 KB per VF): page 0 registers, page 1 MSI-X
  localparam int VF_BAR0_SIZE_LOG = 13;
  localparam logic [12:0] VF_GLOBAL_BASE    = 13'h0000;
  localparam logic [12:0] VF_MAILBOX_BASE   = 13'h0100;
  localparam logic [12:0] VF_FLOW_BASE      = 13'h0200;
  localparam logic [12:0] VF_QUEUE_BASE     = 13'h0400;
  localparam logic [12:0] VF_IRQ_MOD_BASE   = 13'h0800;
  localparam logic [12:0] VF_MSIX_TABLE     = 13'h1000;
  localparam logic [12:0] VF_MSIX_PBA       = 13'h1800;

  // Queue pair register block (64 bytes), in the PF ring table and VF slots
  localparam logic [5:0] QREG_RX_BASE = 6'h00;
  localparam logic [5:0] QREG_RX_CTRL = 6'h08;
  localparam logic [5:0] QREG_RX_HEAD = 6'h10;
  localparam logic [5:0] QREG_RX_TAIL = 6'h18;
  localparam logic [5:0] QREG_TX_BASE = 6'h20;
  localparam logic [5:0] QREG_TX_CTRL = 6'h28;
  localparam logic [5:0] QREG_TX_HEAD = 6'h30;
  localparam logic [5:0] QREG_TX_TAIL = 6'h38;
  localparam int QREG_BLOCK_BYTES = 64;

  // ===========================================================================
  // Function control (hep_cfg_space to every unit)
  // ===========================================================================

  typedef enum logic [1:0] {
    MPS_128 = 2'd0,
    MPS_256 = 2'd1
  } mps_e;

  typedef enum logic [1:0] {
    MRRS_128 = 2'd0,
    MRRS_256 = 2'd1,
    MRRS_512 = 2'd2
  } mrrs_e;

  typedef struct packed {
    logic [NUM_FUNC-1:0] enable;
    logic [NUM_FUNC-1:0] memory_enable;
    logic [NUM_FUNC-1:0] bus_master;
    logic [NUM_FUNC-1:0] msix_enable;
    logic [NUM_FUNC-1:0] msix_mask;
    logic [NUM_FUNC-1:0] quiesce_req;
    logic [NUM_FUNC-1:0] quiesced;
    logic [NUM_FUNC-1:0] reset_req;
    logic [7:0]          bus;
    mps_e                mps;
    mrrs_e               mrrs;
  } func_ctrl_t;

  typedef struct packed {
    logic [ADDR_W-1:PF_BAR0_SIZE_LOG] pf_bar0;
    logic [ADDR_W-1:VF_BAR0_SIZE_LOG] vf_bar0;
    logic [FUNC_W-1:0]                num_vfs;
  } bar_map_t;

  // Units that acknowledge quiesce and reset requests
  typedef enum logic [3:0] {
    ACK_TLP_TX   = 4'd0,
    ACK_CPL      = 4'd1,
    ACK_MMIO     = 4'd2,
    ACK_QMGR     = 4'd3,
    ACK_DMA_RX   = 4'd4,
    ACK_DMA_TX   = 4'd5,
    ACK_XLATE    = 4'd6,
    ACK_IRQ      = 4'd7,
    ACK_CLASSIFY = 4'd8,
    ACK_FLOW     = 4'd9,
    ACK_PORT0    = 4'd10,
    ACK_PORT1    = 4'd11
  } ack_unit_e;

  localparam int NUM_ACK_UNITS = 12;

  typedef struct packed {
    logic [NUM_FUNC-1:0] quiesce_ack;
    logic [NUM_FUNC-1:0] reset_ack;
  } func_ack_t;

  // ===========================================================================
  // Completion tracker clients
  // ===========================================================================

  typedef enum logic [1:0] {
    CPL_CLIENT_QMGR  = 2'd0,
    CPL_CLIENT_DMA_TX = 2'd1,
    CPL_CLIENT_XLATE = 2'd2
  } cpl_client_e;

  localparam int NUM_CPL_CLIENTS   = 3;
  localparam int CPL_BUF_LINES     = 512;
  localparam int CPL_LINE_W        = 9;
  localparam int CPL_TX_LINES      = 384;
  localparam int CPL_TX_TAGS       = 80;
  localparam int CPL_DESC_LINES    = 64;
  localparam int CPL_WALK_LINES    = 16;
  localparam int READ_LINES_MAX    = MRRS_BYTES_MAX / LINE_BYTES;
  localparam int READ_LINES_W      = 4;
  localparam int CPL_TIMEOUT_DEFAULT = 45000;

  typedef enum logic [2:0] {
    RD_OK        = 3'd0,
    RD_UR        = 3'd1,
    RD_CA        = 3'd2,
    RD_POISON    = 3'd3,
    RD_TIMEOUT   = 3'd4,
    RD_MALFORMED = 3'd5,
    RD_WITHDRAWN = 3'd6
  } read_status_e;

  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic [READ_LINES_W-1:0] lines;
    logic                    reserved;
  } tag_alloc_req_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    read_status_e     status;
    logic [63:0]      first_qword;
  } read_done_t;

  typedef struct packed {
    logic [TAG_W-1:0]                tag;
    logic [READ_LINES_W-2:0]         line;
  } cpl_rd_req_t;

  // ===========================================================================
  // Translation
  // ===========================================================================

  localparam int XL_SETS         = 256;
  localparam int XL_SET_W        = 8;
  localparam int XL_WAYS         = 4;
  localparam int XL_WAY_W        = 2;
  localparam int XL_GEN_W        = 11;
  localparam int XL_WALK_CACHE   = 64;
  localparam int XL_WALKERS      = 16;
  localparam int XL_PIN_COUNT_W  = 7;

  // Pin slots of each client. A TX frame holds a pin for each page of its
  // buffer for about 480 cycles at 1 us latency, so 256-byte frames at line
  // rate need up to 97 when their buffers cross a page. The request's context
  // field covers the largest client.
  localparam int XL_CTX_W        = 7;
  localparam int XL_PIN_IDS      = 64;
  localparam int XL_TX_PIN_IDS   = 128;
  localparam int IOVA_W          = 64;
  localparam int PT_LEVELS_MAX   = 3;
  localparam int PT_INDEX_W      = 9;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  typedef enum logic [2:0] {
    XL_OK             = 3'd0,
    XL_NOT_PRESENT    = 3'd1,
    XL_PERMISSION     = 3'd2,
    XL_OUT_OF_RANGE   = 3'd3,
    XL_READ_ERROR     = 3'd4,
    XL_VF_DISABLED    = 3'd5
  } xlate_status_e;

  typedef enum logic {
    ACCESS_READ  = 1'b0,
    ACCESS_WRITE = 1'b1
  } access_e;

  typedef enum logic [1:0] {
    XL_CLIENT_DMA_RX = 2'd0,
    XL_CLIENT_DMA_TX = 2'd1,
    XL_CLIENT_QMGR   = 2'd2
  } xlate_client_e;

  localparam int NUM_XL_CLIENTS = 3;

  // Page-table entry bits
  localparam int PTE_PRESENT = 0;
  localparam int PTE_READ    = 1;
  localparam int PTE_WRITE   = 2;
  localparam int PTE_LEAF    = 3;

  typedef struct packed {
    logic [XL_CTX_W-1:0] ctx;
    logic [FUNC_W-1:0]   func;
    logic [IOVA_W-1:0]   iova;
    access_e             access;
    logic                pin;
  } xlate_req_t;

  typedef struct packed {
    logic [XL_SET_W-1:0] set;
    logic [XL_WAY_W-1:0] way;
  } pin_handle_t;

  typedef struct packed {
    logic [XL_CTX_W-1:0] ctx;
    xlate_status_e       status;
    logic [ADDR_W-1:0]   phys_addr;
    logic [30:0]         bytes_to_end;
    page_size_e          page_size;
    pin_handle_t         handle;
  } xlate_rsp_t;

  typedef struct packed {
    logic [XL_CTX_W-1:0] ctx;
    pin_handle_t         handle;
  } pin_release_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    xlate_status_e     reason;
    logic [IOVA_W-1:0] iova;
    access_e           access;
  } fault_rec_t;

  localparam int IRQ_FRAMES_W = 4;

  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic [VECTOR_W-1:0]     vector;
    logic [IRQ_FRAMES_W-1:0] frames;
  } irq_event_t;

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  localparam int DESC_BYTES    = 16;
  localparam int DESC_BATCH    = 8;
  localparam int DESC_RING_CAP = 256;
  localparam int DMA_RX_CTX    = 32;
  localparam int DMA_TX_CTX    = 64;

  typedef enum logic [7:0] {
    DESC_ST_OK         = 8'h00,
    DESC_ST_TOO_SMALL  = 8'h01,
    DESC_ST_XLATE      = 8'h02,
    DESC_ST_READ_ERROR = 8'h03,
    DESC_ST_BAD_LENGTH = 8'h04
  } desc_status_e;

  typedef enum logic [1:0] {
    DQ_OK       = 2'd0,
    DQ_EMPTY    = 2'd1,
    DQ_DISABLED = 2'd2
  } desc_rsp_status_e;

  typedef struct packed {
    logic [XL_CTX_W-1:0]      ctx;
    logic [FUNC_W-1:0]        func;
    logic [LOCAL_QUEUE_W-1:0] queue;
  } desc_req_t;

  typedef struct packed {
    logic [XL_CTX_W-1:0]     ctx;
    desc_rsp_status_e        status;
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [IOVA_W-1:0]       buffer;
    logic [15:0]             length;
  } desc_rsp_t;

  typedef struct packed {
    logic [RING_W-1:0]       ring;
    logic [FUNC_W-1:0]       func;
    logic [RING_INDEX_W-1:0] index;
    logic [IOVA_W-1:0]       buffer;
    logic [15:0]             length;
  } tx_desc_t;

  typedef struct packed {
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [15:0]             length;
    desc_status_e            status;
  } desc_done_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [IOVA_W-1:0] iova;
  } xlate_prefetch_t;

  // ===========================================================================
  // Ethernet frames
  // ===========================================================================

  localparam int NUM_PORTS        = 2;
  localparam int PKT_BLOCK_BYTES  = 256;
  localparam int PKT_BLOCKS       = 256;
  localparam int PKT_BLOCK_W      = 8;
  localparam int PKT_BEATS_PER_BLOCK = PKT_BLOCK_BYTES / BEAT_BYTES;
  localparam int FRAME_SEQ_W      = 8;
  localparam int PARSE_WINDOW_BYTES = 192;

  // MAC RX tuser bits
  localparam int MAC_RX_USER_W    = 2;
  localparam int MAC_RX_USER_SOF  = 0;
  localparam int MAC_RX_USER_ERR  = 1;

  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  user;
  } axis_beat_t;

  typedef struct packed {
    logic [PKT_BLOCK_W-1:0] block;
    logic [1:0]             beat;
  } pkt_addr_t;

  // ===========================================================================
  // Classification
  // ===========================================================================

  typedef enum logic [2:0] {
    PARSE_OK            = 3'd0,
    PARSE_BEYOND_WINDOW = 3'd1,
    PARSE_MALFORMED     = 3'd2,
    PARSE_FRAGMENT      = 3'd3,
    PARSE_NON_IP        = 3'd4
  } parse_status_e;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic              ip_v6;
    logic [7:0]        protocol;
    logic [15:0]       src_port;
    logic [15:0]       dst_port;
    logic [127:0]      src_addr;
    logic [127:0]      dst_addr;
  } flow_key_t;

  localparam int FLOW_KEY_W = $bits(flow_key_t);

  typedef struct packed {
    logic                   port;
    logic [FRAME_SEQ_W-1:0] seq;
    parse_status_e          status;
    logic                   vlan_valid;
    logic [11:0]            vlan;
    flow_key_t              key;
  } key_rec_t;

  typedef enum logic [1:0] {
    ACT_DELIVER = 2'd0,
    ACT_FORWARD = 2'd1,
    ACT_DROP    = 2'd2
  } action_kind_e;

  typedef struct packed {
    action_kind_e             kind;
    logic [LOCAL_QUEUE_W-1:0] queue;
  } action_t;

  localparam int ACTION_W = $bits(action_t);

  // Counter rows hold 16 counters of 48 bits, one row per function
  typedef enum logic [3:0] {
    CNT_RX_DELIVERED   = 4'd0,
    CNT_RX_FORWARDED   = 4'd1,
    CNT_TX_SENT        = 4'd2,
    CNT_DROP_MALFORMED = 4'd3,
    CNT_DROP_NO_INSTANCE = 4'd4,
    CNT_DROP_FLOW      = 4'd5,
    CNT_DROP_ACL       = 4'd6,
    CNT_DROP_MAC_ERROR = 4'd7,
    CNT_DROP_OVERFLOW  = 4'd8,
    CNT_DROP_NO_DESC   = 4'd9,
    CNT_DROP_NOT_PRESENT = 4'd10,
    CNT_DROP_PERMISSION  = 4'd11,
    CNT_DROP_OUT_OF_RANGE = 4'd12,
    CNT_DROP_READ_ERROR  = 4'd13,
    CNT_DROP_VF_DISABLED = 4'd14,
    CNT_TX_ERROR       = 4'd15
  } counter_e;

  // Drop counter of a failed translation
  function automatic counter_e fault_counter(xlate_status_e status);
    case (status)
      XL_NOT_PRESENT:  return CNT_DROP_NOT_PRESENT;
      XL_PERMISSION:   return CNT_DROP_PERMISSION;
      XL_OUT_OF_RANGE: return CNT_DROP_OUT_OF_RANGE;
      XL_READ_ERROR:   return CNT_DROP_READ_ERROR;
      default:         return CNT_DROP_VF_DISABLED;
    endcase
  endfunction

  localparam int NUM_COUNTERS = 16;
  localparam int COUNTER_W    = 48;

  typedef struct packed {
    action_kind_e             kind;
    logic [FUNC_W-1:0]        func;
    logic [LOCAL_QUEUE_W-1:0] queue;
    counter_e                 reason;
  } verdict_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    counter_e          counter;
  } count_event_t;

  // Counts of several frames of one outcome at once, as the counter unit
  // takes them from every source
  localparam int COUNT_AMOUNT_W = 16;

  typedef struct packed {
    logic [FUNC_W-1:0]         func;
    counter_e                  counter;
    logic [COUNT_AMOUNT_W-1:0] amount;
  } count_batch_t;

  typedef enum logic [2:0] {
    COUNT_SRC_PORT0  = 3'd0,
    COUNT_SRC_PORT1  = 3'd1,
    COUNT_SRC_DMA_RX = 3'd2,
    COUNT_SRC_DMA_TX = 3'd3,
    COUNT_SRC_QMGR   = 3'd4
  } count_src_e;

  localparam int NUM_COUNT_SRC = 5;

  typedef struct packed {
    logic [FUNC_W-1:0]        func;
    logic [LOCAL_QUEUE_W-1:0] queue;
    logic [PKT_BLOCK_W-1:0]   block;
    logic [FRAME_LEN_W-1:0]   length;
  } rx_frame_t;

  // Flow table
  localparam int FLOW_BUCKETS    = 2048;
  localparam int FLOW_BUCKET_W   = 11;
  localparam int FLOW_WAYS       = 4;
  localparam int FLOW_GEN_W      = 15;
  localparam int FLOW_CMD_DEPTH  = 16;
  localparam int FLOW_RESULT_DEPTH = 8;
  localparam int FLOW_MOVES_MAX  = 3;
  localparam logic [31:0] FLOW_CRC_POLY = 32'h04C1_1DB7;

  typedef struct packed {
    logic                   valid;
    logic [FLOW_GEN_W-1:0]  gen;
    flow_key_t              key;
    action_t                action;
    logic [FLOW_BUCKET_W-1:0] alt_bucket;
  } flow_entry_t;

  typedef enum logic [1:0] {
    FLOW_OP_INSERT = 2'd0,
    FLOW_OP_DELETE = 2'd1
  } flow_op_e;

  typedef enum logic [2:0] {
    FLOW_RES_INSERTED  = 3'd0,
    FLOW_RES_UPDATED   = 3'd1,
    FLOW_RES_DELETED   = 3'd2,
    FLOW_RES_NOT_FOUND = 3'd3,
    FLOW_RES_FULL      = 3'd4,
    FLOW_RES_DENIED    = 3'd5
  } flow_result_e;

  typedef struct packed {
    logic                   hit;
    action_t                action;
  } flow_rsp_t;

  // ACL
  localparam int ACL_RULES   = 256;
  localparam int ACL_RULE_W  = 8;

  typedef struct packed {
    logic                  hit;
    logic [ACL_RULE_W-1:0] rule;
    action_t               action;
  } acl_rsp_t;

endpackage
