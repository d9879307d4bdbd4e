// =============================================================================
// hep_tlp_rx.sv : TLP ingress decode and routing
// =============================================================================

module hep_tlp_rx
  import hep_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic        [    DATA_W-1:0] pcie_rx_data,
  input  logic                         pcie_rx_sop,
  input  logic                         pcie_rx_eop,
  input  logic        [DW_INDEX_W-1:0] pcie_rx_eop_dw,
  input  logic                         pcie_rx_valid,
  output logic                         pcie_np_credit_return,
  output logic                         tlprx_cfg_req_valid,
  output cfg_req_t                     tlprx_cfg_req,
  output logic                         tlprx_mmio_req_valid,
  output mem_req_t                     tlprx_mmio_req,
  output logic                         tlprx_cpl_valid,
  output tlp_beat_t                    tlprx_cpl_beat,
  output cpl_hdr_t                     tlprx_cpl_hdr,
  input  bar_map_t                     cfg_tlprx_bar_map,
  input  logic                         cfg_tlprx_np_done,
  input  logic                         mmio_tlprx_np_done,
  output logic                         tlprx_cfg_err_valid,
  output err_event_t                   tlprx_cfg_err,
  input  func_ctrl_t                   cfg_func_ctrl,
  output logic                         tlprx_tlptx_req_valid,
  output egress_req_t                  tlprx_tlptx_req,
  input  logic                         tlptx_tlprx_req_ready
);

  localparam int INDEX_W = 7;
  localparam int CREDIT_W = $clog2(NP_REQ_MAX + 1) + 1;
  localparam int MAX_PAYLOAD_DW = MPS_BYTES_MAX / 4;

  typedef enum logic [3:0] {
    RX_MEM_RD,
    RX_MEM_WR,
    RX_CFG_RD,
    RX_CFG_WR,
    RX_CPL,
    RX_CPL_LOCKED,
    RX_MSG,
    RX_UNSUPPORTED,
    RX_RESERVED
  } rx_kind_e;

  typedef enum logic [1:0] {
    OUT_NONE,
    OUT_CFG,
    OUT_MMIO,
    OUT_UR
  } rx_outcome_e;

  // Decoded request, carried down the request pipeline
  typedef struct packed {
    rx_kind_e          kind;
    logic              non_posted;
    logic              poisoned;
    logic [9:0]        length;
    req_info_t         info;
    logic [3:0]        first_be;
    logic [3:0]        last_be;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        cfg_bus;
    logic [7:0]        cfg_function;
    logic [9:0]        cfg_dword;
    logic [31:0]       payload_0;
    logic [31:0]       payload_1;
    logic [11:0]       ur_byte_count;
    logic [6:0]        ur_lower_addr;
    logic [127:0]      header;
  } rx_req_t;

  // Decoded header of the TLP in flight, with its expected end
  typedef struct packed {
    rx_req_t               req;
    logic                  oversize;
    logic [INDEX_W-1:0]    last_index;
    logic [DW_INDEX_W-1:0] last_dw;
  } rx_hdr_t;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                  rx_valid_s1;
  logic                  rx_sop_s1;
  logic                  rx_eop_s1;
  logic [DW_INDEX_W-1:0] rx_eop_dw_s1;
  logic [    DATA_W-1:0] rx_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_s1 <= 1'b0;
    end else begin
      rx_valid_s1 <= pcie_rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pcie_rx_valid) begin
      rx_sop_s1    <= pcie_rx_sop;
      rx_eop_s1    <= pcie_rx_eop;
      rx_eop_dw_s1 <= pcie_rx_eop_dw;
      rx_data_s1   <= pcie_rx_data;
    end
  end

  // ===========================================================================
  // Header decode
  // ===========================================================================

  rx_hdr_t dec_hdr;

  function automatic logic [1:0] first_offset(logic [2:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic [1:0] last_offset(logic [3:0] be);
    if (be[3]) return 2'd0;
    if (be[2]) return 2'd1;
    if (be[1]) return 2'd2;
    if (be[0]) return 2'd3;
    return 2'd0;
  endfunction

  function automatic logic [31:0] dword_swap(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  always_comb begin
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    logic [31:0] dw3;
    logic [ 2:0] fmt;
    logic [ 4:0] tlp_type;
    logic [10:0] data_dw;
    logic [10:0] total_minus_one;
    logic [ 3:0] read_last_be;
    logic [11:0] read_bytes;

    // Stream byte 0 is header byte 0, so each header dword is byte-swapped
    // into its numeric form here
    dw0                  = dword_swap(rx_data_s1[31:0]);
    dw1                  = dword_swap(rx_data_s1[63:32]);
    dw2                  = dword_swap(rx_data_s1[95:64]);
    dw3                  = dword_swap(rx_data_s1[127:96]);
    fmt                  = dw0[31:29];
    tlp_type             = dw0[28:24];

    dec_hdr              = '0;
    dec_hdr.req.poisoned = dw0[14] && fmt[1];
    dec_hdr.req.length   = dw0[9:0];

    // Fmt and type. Fmt 100 is a TLP prefix, which is not supported.
    case (tlp_type)
      5'b00000: dec_hdr.req.kind = fmt[2] ? RX_RESERVED : (fmt[1] ? RX_MEM_WR : RX_MEM_RD);
      5'b00001: dec_hdr.req.kind = (fmt[2:1] == 2'b00) ? RX_UNSUPPORTED : RX_RESERVED;
      5'b00010, 5'b00101: dec_hdr.req.kind = (fmt[2] || fmt[0]) ? RX_RESERVED : RX_UNSUPPORTED;
      5'b00100:
      dec_hdr.req.kind = (fmt[2] || fmt[0]) ? RX_RESERVED : (fmt[1] ? RX_CFG_WR : RX_CFG_RD);
      5'b01010: dec_hdr.req.kind = (fmt[2] || fmt[0]) ? RX_RESERVED : RX_CPL;
      5'b01011: dec_hdr.req.kind = (fmt[2] || fmt[0]) ? RX_RESERVED : RX_CPL_LOCKED;
      5'b01100, 5'b01101, 5'b01110:
      dec_hdr.req.kind = (fmt[2:1] == 2'b01) ? RX_UNSUPPORTED : RX_RESERVED;
      default: begin
        if (tlp_type[4:3] == 2'b10 && fmt[2:0] inside {3'b001, 3'b011}) begin
          dec_hdr.req.kind = RX_MSG;
        end else begin
          dec_hdr.req.kind = RX_RESERVED;
        end
      end
    endcase
    dec_hdr.req.non_posted = dec_hdr.req.kind inside {RX_MEM_RD, RX_CFG_RD, RX_CFG_WR, RX_UNSUPPORTED};

    // Expected end of the TLP from its Length field
    data_dw = (dw0[9:0] == 10'd0) ? 11'd1024 : {1'b0, dw0[9:0]};
    total_minus_one = (fmt[0] ? 11'd3 : 11'd2) + (fmt[1] ? data_dw : 11'd0);
    dec_hdr.last_index = INDEX_W'(total_minus_one[10:4]);
    dec_hdr.last_dw = total_minus_one[3:0];
    case (dec_hdr.req.kind)
      RX_MEM_WR, RX_CPL:    dec_hdr.oversize = fmt[1] && (data_dw > 11'(MAX_PAYLOAD_DW));
      RX_CFG_RD, RX_CFG_WR: dec_hdr.oversize = (dw0[9:0] != 10'd1);
      default:              dec_hdr.oversize = 1'b0;
    endcase

    // Requester fields, in DW2 for completions
    dec_hdr.req.info.tc   = dw0[22:20];
    dec_hdr.req.info.attr = {dw0[18], dw0[13:12]};
    if (dec_hdr.req.kind == RX_CPL) begin
      dec_hdr.req.info.requester_id = dw2[31:16];
      dec_hdr.req.info.tag          = dw2[15:8];
    end else begin
      dec_hdr.req.info.requester_id = dw1[31:16];
      dec_hdr.req.info.tag          = dw1[15:8];
    end
    dec_hdr.req.first_be = dw1[3:0];
    dec_hdr.req.last_be = dw1[7:4];
    dec_hdr.req.addr = fmt[0] ? {dw2, dw3[31:2], 2'b00} : {32'd0, dw2[31:2], 2'b00};
    dec_hdr.req.cfg_bus = dw2[31:24];
    dec_hdr.req.cfg_function = dw2[23:16];
    dec_hdr.req.cfg_dword = dw2[11:2];
    dec_hdr.req.payload_0 = fmt[0] ? rx_data_s1[159:128] : rx_data_s1[127:96];
    dec_hdr.req.payload_1 = fmt[0] ? rx_data_s1[191:160] : rx_data_s1[159:128];

    // Byte count and lower address of a UR completion. Memory reads report
    // their own, and every other request reports 4 and 0.
    read_last_be = (dw0[9:0] == 10'd1) ? dw1[3:0] : dw1[7:4];
    read_bytes =
      12'({data_dw, 2'b00} - 13'(first_offset(dw1[2:0])) - 13'(last_offset(read_last_be)));
    if (tlp_type[4:1] == 4'b0000) begin
      dec_hdr.req.ur_byte_count = read_bytes;
      dec_hdr.req.ur_lower_addr = {fmt[0] ? dw3[6:2] : dw2[6:2], first_offset(dw1[2:0])};
    end else begin
      dec_hdr.req.ur_byte_count = 12'd4;
      dec_hdr.req.ur_lower_addr = 7'd0;
    end

    dec_hdr.req.header = {fmt[0] ? dw3 : 32'd0, dw2, dw1, dw0};
  end

  // ===========================================================================
  // Beat framing
  // ===========================================================================

  logic               rx_inside_q;
  logic [INDEX_W-1:0] rx_index_q;
  logic               rx_take;

  assign rx_take = rx_valid_s1 && (rx_sop_s1 || rx_inside_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_inside_q <= 1'b0;
      rx_index_q  <= '0;
    end else if (rx_take) begin
      rx_inside_q <= !rx_eop_s1;
      if (rx_sop_s1) begin
        rx_index_q <= INDEX_W'(1);
      end else if (rx_index_q != '1) begin
        rx_index_q <= rx_index_q + 1'b1;
      end
    end
  end

  logic                    dec_valid_s2;
  tlp_beat_t               dec_beat_s2;
  logic      [INDEX_W-1:0] dec_index_s2;
  rx_hdr_t                 dec_hdr_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s2 <= 1'b0;
    end else begin
      dec_valid_s2 <= rx_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_take) begin
      dec_beat_s2.data   <= rx_data_s1;
      dec_beat_s2.sop    <= rx_sop_s1;
      dec_beat_s2.eop    <= rx_eop_s1;
      dec_beat_s2.eop_dw <= rx_eop_dw_s1;
      dec_index_s2       <= rx_sop_s1 ? '0 : rx_index_q;
    end
    if (rx_take && rx_sop_s1) begin
      dec_hdr_s2 <= dec_hdr;
    end
  end

  // ===========================================================================
  // Completions to the tracker
  // ===========================================================================

  cpl_hdr_t dec_cpl_hdr;

  always_comb begin
    dec_cpl_hdr.tag          = dec_hdr_s2.req.info.tag;
    dec_cpl_hdr.status       = cpl_status_e'(dec_hdr_s2.req.header[47:45]);
    dec_cpl_hdr.poisoned     = dec_hdr_s2.req.poisoned;
    dec_cpl_hdr.byte_count   = dec_hdr_s2.req.header[43:32];
    dec_cpl_hdr.lower_addr   = dec_hdr_s2.req.header[70:64];
    dec_cpl_hdr.length_dw    = dec_hdr_s2.req.header[30] ? dec_hdr_s2.req.length : 10'd0;
    dec_cpl_hdr.requester_id = dec_hdr_s2.req.info.requester_id;
  end

  hep_tlp_rx_cpl u_cpl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dec_cpl_valid_s2     (dec_valid_s2 && (dec_hdr_s2.req.kind == RX_CPL) && !dec_hdr_s2.oversize),
    .dec_cpl_beat_s2      (dec_beat_s2),
    .dec_cpl_index_s2     (dec_index_s2),
    .dec_cpl_last_index_s2(dec_hdr_s2.last_index),
    .dec_cpl_last_dw_s2   (dec_hdr_s2.last_dw),
    .dec_cpl_hdr_s2       (dec_cpl_hdr),
    .tlprx_cpl_valid      (tlprx_cpl_valid),
    .tlprx_cpl_beat       (tlprx_cpl_beat),
    .tlprx_cpl_hdr        (tlprx_cpl_hdr)
  );

  // ===========================================================================
  // Length check and BAR compares
  // ===========================================================================

  logic                           req_valid_s3;
  rx_req_t                        req_hdr_s3;
  logic                           req_malformed_s3;
  logic                           req_pf_hit_s3;
  logic    [VF_BAR0_SIZE_LOG+6:0] req_vf_low_s3;
  logic    [                31:0] req_vf_high_s3;

  // The BAR bases are registered before the compares. A BAR changes only by
  // a configuration write, and its completion leaves the block several
  // cycles after these registers hold the new base.
  logic    [ADDR_W-1:PF_BAR0_SIZE_LOG] pf_bar0_q;
  logic    [ADDR_W-1:VF_BAR0_SIZE_LOG] vf_bar0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_bar0_q <= '0;
      vf_bar0_q <= '0;
    end else begin
      pf_bar0_q <= cfg_tlprx_bar_map.pf_bar0;
      vf_bar0_q <= cfg_tlprx_bar_map.vf_bar0;
    end
  end

  // The VF aperture offset is a 51-bit subtract. Both halves are taken in
  // s3, the borrow of the low half in the top bit of req_vf_low_s3, and s4
  // folds the borrow into a compare of the high half, so no stage carries
  // more than one 32-bit subtract.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s3 <= 1'b0;
    end else begin
      req_valid_s3 <= dec_valid_s2 && dec_beat_s2.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid_s2 && dec_beat_s2.eop) begin
      req_hdr_s3 <= dec_hdr_s2.req;
      req_malformed_s3 <= (dec_hdr_s2.req.kind == RX_RESERVED) || dec_hdr_s2.oversize ||
                          (dec_index_s2 != dec_hdr_s2.last_index) ||
                          (dec_beat_s2.eop_dw != dec_hdr_s2.last_dw);
      req_pf_hit_s3    <= (dec_hdr_s2.req.addr[ADDR_W-1:PF_BAR0_SIZE_LOG] == pf_bar0_q);
      req_vf_low_s3    <= {1'b0, dec_hdr_s2.req.addr[31:VF_BAR0_SIZE_LOG]} -
                          {1'b0, vf_bar0_q[31:VF_BAR0_SIZE_LOG]};
      req_vf_high_s3   <= dec_hdr_s2.req.addr[63:32] - vf_bar0_q[63:32];
    end
  end

  logic                           req_valid_s4;
  rx_req_t                        req_hdr_s4;
  logic                           req_malformed_s4;
  logic                           req_pf_hit_s4;
  logic    [VF_BAR0_SIZE_LOG+5:0] req_vf_low_s4;
  logic                           req_vf_high_zero_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s4 <= 1'b0;
    end else begin
      req_valid_s4 <= req_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_s3) begin
      req_hdr_s4 <= req_hdr_s3;
      req_malformed_s4 <= req_malformed_s3;
      req_pf_hit_s4 <= req_pf_hit_s3;
      req_vf_low_s4 <= req_vf_low_s3[VF_BAR0_SIZE_LOG+5:0];
      req_vf_high_zero_s4 <= req_vf_low_s3[VF_BAR0_SIZE_LOG+6] ? (req_vf_high_s3 == 32'd1)
                                                                : (req_vf_high_s3 == '0);
    end
  end

  logic                 req_valid_s5;
  rx_req_t              req_hdr_s5;
  logic                 req_malformed_s5;
  logic                 req_pf_hit_s5;
  logic                 req_vf_hit_s5;
  logic    [FUNC_W-1:0] req_vf_func_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s5 <= 1'b0;
    end else begin
      req_valid_s5 <= req_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_s4) begin
      req_hdr_s5 <= req_hdr_s4;
      req_malformed_s5 <= req_malformed_s4;
      req_pf_hit_s5 <= req_pf_hit_s4;
      req_vf_hit_s5    <= req_vf_high_zero_s4 &&
                          (req_vf_low_s4[VF_BAR0_SIZE_LOG+5:FUNC_W] == '0) &&
                          (req_vf_low_s4[FUNC_W-1:0] < cfg_tlprx_bar_map.num_vfs);
      req_vf_func_s5 <= req_vf_low_s4[FUNC_W-1:0] + 1'b1;
    end
  end

  // ===========================================================================
  // Outcome
  // ===========================================================================

  rx_outcome_e              out_kind;
  err_kind_e                out_error;
  logic        [FUNC_W-1:0] out_func;
  logic                     out_credit;

  // Function state padded to the full index range, so no lookup runs past
  // the last function
  localparam int FUNC_SPACE = 1 << FUNC_W;

  logic [FUNC_SPACE-1:0] func_open;
  logic [FUNC_SPACE-1:0] func_exists;

  logic [  NUM_FUNC-1:0] func_open_state;

  assign func_open_state = cfg_func_ctrl.enable & cfg_func_ctrl.memory_enable &
                           ~cfg_func_ctrl.quiesce_req & ~cfg_func_ctrl.reset_req;
  assign func_open = {(FUNC_SPACE - NUM_FUNC)'(0), func_open_state};
  assign func_exists = {(FUNC_SPACE - NUM_FUNC)'(0), cfg_func_ctrl.enable};

  always_comb begin
    logic              memory;
    logic              bar_hit;
    logic [FUNC_W-1:0] mem_func;
    logic              mem_open;
    logic              size_ok;
    logic              cfg_in_range;
    logic [FUNC_W-1:0] cfg_func;
    logic              cfg_exists;

    memory = req_hdr_s5.kind inside {RX_MEM_RD, RX_MEM_WR};
    bar_hit = req_pf_hit_s5 || req_vf_hit_s5;
    mem_func = req_pf_hit_s5 ? FUNC_W'(PF_FUNC) : (req_vf_hit_s5 ? req_vf_func_s5 : FUNC_W'(PF_FUNC));
    mem_open = func_open[mem_func];
    size_ok = (req_hdr_s5.length == 10'd1) || ((req_hdr_s5.length == 10'd2) && !req_hdr_s5.addr[2]);

    cfg_in_range = (req_hdr_s5.cfg_function <= 8'(NUM_VF));
    cfg_func = cfg_in_range ? req_hdr_s5.cfg_function[FUNC_W-1:0] : FUNC_W'(PF_FUNC);
    cfg_exists = cfg_in_range && func_exists[cfg_func];

    out_kind = OUT_NONE;
    out_error = ERR_NONE;
    out_func = memory ? mem_func : cfg_func;
    out_credit = 1'b0;

    if (req_malformed_s5) begin
      out_error  = ERR_MALFORMED;
      out_func   = FUNC_W'(PF_FUNC);
      out_credit = req_hdr_s5.non_posted;
    end else begin
      case (req_hdr_s5.kind)
        RX_MEM_RD: begin
          if (bar_hit && mem_open && size_ok) begin
            out_kind = OUT_MMIO;
          end else begin
            out_kind  = OUT_UR;
            out_error = ERR_UNSUPPORTED;
          end
        end
        // Unsupported request takes precedence over poisoned TLP received,
        // so EP is looked at only once the request would be served
        RX_MEM_WR: begin
          if (!(bar_hit && mem_open && size_ok)) begin
            out_error = ERR_UNSUPPORTED;
          end else if (req_hdr_s5.poisoned) begin
            out_error = ERR_POISONED;
          end else begin
            out_kind = OUT_MMIO;
          end
        end
        RX_CFG_RD, RX_CFG_WR: begin
          if (!cfg_exists) begin
            out_kind  = OUT_UR;
            out_error = ERR_UNSUPPORTED;
          end else if (req_hdr_s5.poisoned) begin
            out_kind  = OUT_UR;
            out_error = ERR_POISONED;
          end else begin
            out_kind = OUT_CFG;
          end
        end
        RX_UNSUPPORTED: begin
          out_kind  = OUT_UR;
          out_error = ERR_UNSUPPORTED;
          out_func  = FUNC_W'(PF_FUNC);
        end
        RX_CPL_LOCKED: begin
          out_error = ERR_UNEXPECTED_CPL;
          out_func  = FUNC_W'(PF_FUNC);
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Outputs to configuration space, MMIO and the error log
  // ===========================================================================

  cfg_req_t out_cfg_req;
  mem_req_t out_mmio_req;

  always_comb begin
    out_cfg_req.write = (req_hdr_s5.kind == RX_CFG_WR);
    out_cfg_req.func = out_func;
    out_cfg_req.bus = req_hdr_s5.cfg_bus;
    out_cfg_req.dword = req_hdr_s5.cfg_dword;
    out_cfg_req.byte_enable = req_hdr_s5.first_be;
    out_cfg_req.wdata = req_hdr_s5.payload_0;
    out_cfg_req.info = req_hdr_s5.info;

    // Dwords go to their lanes of the aligned qword
    out_mmio_req.write = (req_hdr_s5.kind == RX_MEM_WR);
    out_mmio_req.func = out_func;
    out_mmio_req.vf_bar = !req_pf_hit_s5;
    out_mmio_req.offset    = req_pf_hit_s5 ? req_hdr_s5.addr[PF_BAR0_SIZE_LOG-1:0] :
                             20'(req_hdr_s5.addr[VF_BAR0_SIZE_LOG-1:0]);
    out_mmio_req.length_dw = req_hdr_s5.length[1:0];
    if (req_hdr_s5.length == 10'd2) begin
      out_mmio_req.byte_enable = {req_hdr_s5.last_be, req_hdr_s5.first_be};
      out_mmio_req.wdata       = {req_hdr_s5.payload_1, req_hdr_s5.payload_0};
    end else if (req_hdr_s5.addr[2]) begin
      out_mmio_req.byte_enable = {req_hdr_s5.first_be, 4'b0000};
      out_mmio_req.wdata       = {req_hdr_s5.payload_0, 32'd0};
    end else begin
      out_mmio_req.byte_enable = {4'b0000, req_hdr_s5.first_be};
      out_mmio_req.wdata       = {32'd0, req_hdr_s5.payload_0};
    end
    if (req_hdr_s5.kind != RX_MEM_WR) begin
      out_mmio_req.wdata = '0;
    end
    out_mmio_req.info = req_hdr_s5.info;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlprx_cfg_req_valid  <= 1'b0;
      tlprx_mmio_req_valid <= 1'b0;
      tlprx_cfg_err_valid  <= 1'b0;
    end else begin
      tlprx_cfg_req_valid  <= req_valid_s5 && (out_kind == OUT_CFG);
      tlprx_mmio_req_valid <= req_valid_s5 && (out_kind == OUT_MMIO);
      tlprx_cfg_err_valid  <= req_valid_s5 && (out_error != ERR_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_s5) begin
      tlprx_cfg_req        <= out_cfg_req;
      tlprx_mmio_req       <= out_mmio_req;
      tlprx_cfg_err.kind   <= out_error;
      tlprx_cfg_err.func   <= out_func;
      // Errors carry the header in stream byte order
      tlprx_cfg_err.header <= {
        dword_swap(req_hdr_s5.header[127:96]),
        dword_swap(req_hdr_s5.header[95:64]),
        dword_swap(req_hdr_s5.header[63:32]),
        dword_swap(req_hdr_s5.header[31:0])
      };
    end
  end

  // ===========================================================================
  // UR completions
  // ===========================================================================

  // At most NP_REQ_MAX non-posted requests are held, so the queue never fills,
  // the register in front of it included. The register keeps the function
  // state, which arrives late, away from the queue's write enables.
  egress_req_t                            ur_new;
  egress_req_t                            ur_new_q;
  logic                                   ur_found;
  logic                                   ur_push;
  logic                                   ur_push_ready;
  logic        [$clog2(NP_REQ_MAX+1)-1:0] ur_count;

  always_comb begin
    ur_new                  = '0;
    ur_new.kind             = EG_CPL;
    ur_new.func             = out_func;
    ur_new.tag              = req_hdr_s5.info.tag;
    ur_new.cpl_requester_id = req_hdr_s5.info.requester_id;
    ur_new.cpl_status       = CPL_UR;
    ur_new.cpl_byte_count   = req_hdr_s5.ur_byte_count;
    ur_new.cpl_lower_addr   = req_hdr_s5.ur_lower_addr;
    ur_new.cpl_tc           = req_hdr_s5.info.tc;
    ur_new.cpl_attr         = req_hdr_s5.info.attr;
    ur_new.msg_code         = MSG_ERR_COR;
  end

  assign ur_found = req_valid_s5 && (out_kind == OUT_UR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ur_push <= 1'b0;
    end else begin
      ur_push <= ur_found;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_s5) begin
      ur_new_q <= ur_new;
    end
  end

  hep_fifo #(
    .WIDTH  ($bits(egress_req_t)),
    .DEPTH  (NP_REQ_MAX),
    .USE_RAM(1'b0)
  ) u_ur_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(ur_push),
    .push_ready_o(ur_push_ready),
    .push_data_i (ur_new_q),
    .pop_valid_o (tlprx_tlptx_req_valid),
    .pop_ready_i (tlptx_tlprx_req_ready),
    .pop_data_o  (tlprx_tlptx_req),
    .count_o     (ur_count)
  );

  // ===========================================================================
  // Non-posted credit return
  // ===========================================================================

  // Up to four credits can come back in one cycle, and the pulse returns one
  // a cycle, so the rest wait in a count.
  logic                drop_credit_q;
  logic [CREDIT_W-1:0] credit_pending_q;
  logic [         2:0] credit_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_credit_q <= 1'b0;
    end else begin
      drop_credit_q <= req_valid_s5 && out_credit;
    end
  end

  assign credit_events = 3'(cfg_tlprx_np_done) + 3'(mmio_tlprx_np_done) + 3'(drop_credit_q) +
                         3'(tlprx_tlptx_req_valid && tlptx_tlprx_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending_q      <= '0;
      pcie_np_credit_return <= 1'b0;
    end else begin
      credit_pending_q      <= credit_pending_q + CREDIT_W'(credit_events) -
                               CREDIT_W'(credit_pending_q != '0);
      pcie_np_credit_return <= (credit_pending_q != '0);
    end
  end

endmodule
