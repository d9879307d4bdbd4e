// =============================================================================
// hep_xlate_regs.sv : translation settings and invalidation registers
// =============================================================================

module hep_xlate_regs
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter int WALKERS = XL_WALKERS
) (
  input  logic                                             clk,
  input  logic                                             rst_n,
  input  func_ctrl_t                                       cfg_func_ctrl,
  input  reg_req_t                                         mmio_reg_req,
  input  logic                                             mmio_reg_req_valid,
  output logic                                             reg_mmio_rsp_valid,
  output reg_rsp_t                                         reg_mmio_rsp,
  output logic       [       NUM_FUNC-1:0]                 regs_enable,
  output logic       [       NUM_FUNC-1:0][XL_LEVEL_W-1:0] regs_levels,
  output logic       [       NUM_FUNC-1:0][  XL_PPN_W-1:0] regs_root,
  output logic       [XL_WALKER_CNT_W-1:0]                 regs_walker_cap,
  output logic                                             regs_inval_cmd_valid,
  output inv_cmd_t                                         regs_inval_cmd,
  input  logic                                             inval_regs_discard,
  input  logic       [   XL_CMD_CNT_W-1:0]                 inval_regs_free
);

  // ===========================================================================
  // Request stage
  // ===========================================================================

  // Requests are held in a register before decode, because the write decode
  // fans out to every function's settings. The register bus allows a read
  // several cycles and keeps the order of requests to one target.
  logic     reg_req_valid_q;

  // The function field of the request is not decoded here
  /* verilator lint_off UNUSEDSIGNAL */
  reg_req_t reg_req_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_valid_q <= 1'b0;
    end else begin
      reg_req_valid_q <= mmio_reg_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mmio_reg_req_valid) begin
      reg_req_q <= mmio_reg_req;
    end
  end

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [3:0] XLATE_REGION = PF_XLATE_BASE[19:16];
  localparam logic [9:0] INVAL_BLOCK = PF_INVAL_BASE[15:6];
  localparam logic [2:0] REG_INV_CMD = 3'd0;
  localparam logic [2:0] REG_INV_ADDR = 3'd1;
  localparam logic [2:0] REG_INV_LEN = 3'd2;
  localparam logic [2:0] REG_INV_RECORD = 3'd3;
  localparam logic [2:0] REG_INV_STATUS = 3'd4;
  localparam int CTRL_ENABLE = 8;
  localparam int CMD_SCOPE_LO = 8;
  localparam int COOKIE_LO = 32;
  localparam int DISCARD_W = 16;

  logic [      63:0] write_mask;
  logic              in_region;
  logic              xl_hit;
  logic [      10:0] xl_func_raw;
  logic [FUNC_W-1:0] xl_func;
  logic              xl_ctrl_sel;
  logic              cap_hit;
  logic              inv_hit;
  logic [       2:0] inv_sel;
  logic              pf_reset;

  assign pf_reset = cfg_func_ctrl.reset_req[PF_FUNC];

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      write_mask[b*8+:8] = {8{reg_req_q.byte_enable[b]}};
    end
  end

  assign in_region = !reg_req_q.vf_bar && (reg_req_q.offset[19:16] == XLATE_REGION);
  assign xl_func_raw = reg_req_q.offset[14:4];
  assign xl_func = FUNC_W'(xl_func_raw);
  assign xl_ctrl_sel = reg_req_q.offset[3];
  assign xl_hit      = in_region && !reg_req_q.offset[15] && (xl_func_raw != '0) &&
      (xl_func_raw <= 11'(NUM_VF));
  assign cap_hit = in_region && (reg_req_q.offset[15:3] == 13'd1);
  assign inv_hit = in_region && (reg_req_q.offset[15:6] == INVAL_BLOCK);
  assign inv_sel = reg_req_q.offset[5:3];

  function automatic logic [63:0] merge(logic [63:0] old, logic [63:0] data, logic [63:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ===========================================================================
  // Translation settings
  // ===========================================================================

  // Words of every function number, padded so that the read index stays in
  // range
  logic [XL_FUNC_SLOTS-1:0][63:0] root_word;
  logic [XL_FUNC_SLOTS-1:0][63:0] ctrl_word;
  logic [             63:0]       root_selected;
  logic [             63:0]       ctrl_selected;

  always_comb begin
    root_word = '0;
    ctrl_word = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      root_word[f] = {12'd0, regs_root[f], 12'd0};
      ctrl_word[f] = 64'({regs_enable[f], 6'd0, regs_levels[f]});
    end
  end

  assign root_selected = root_word[xl_func];
  assign ctrl_selected = ctrl_word[xl_func];

  // Each function merges the write into its own fields, so no selected word
  // lies on the write path. Fields outside the register layout are dropped.
  logic [XL_PPN_W-1:0] root_mask;

  assign root_mask = write_mask[PHYS_ADDR_W-1:PAGE_SHIFT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_root   <= '0;
      regs_levels <= '0;
      regs_enable <= '0;
    end else if (pf_reset) begin
      regs_root   <= '0;
      regs_levels <= '0;
      regs_enable <= '0;
    end else if (reg_req_valid_q && reg_req_q.write && xl_hit) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (xl_func == FUNC_W'(f)) begin
          if (!xl_ctrl_sel) begin
            regs_root[f] <= (regs_root[f] & ~root_mask) |
                (reg_req_q.wdata[PHYS_ADDR_W-1:PAGE_SHIFT] & root_mask);
          end else begin
            if (reg_req_q.byte_enable[0]) begin
              regs_levels[f] <= reg_req_q.wdata[XL_LEVEL_W-1:0];
            end
            if (reg_req_q.byte_enable[CTRL_ENABLE/8]) begin
              regs_enable[f] <= reg_req_q.wdata[CTRL_ENABLE];
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Walker cap
  // ===========================================================================

  // The cap sits in the reserved control word of function 0. A value of 0 is
  // stored as 1, because a function without walkers would never finish a
  // pinning lookup.
  logic [XL_WALKER_CNT_W-1:0] cap_written;

  always_comb begin
    cap_written = reg_req_q.wdata[XL_WALKER_CNT_W-1:0];
    if (cap_written > XL_WALKER_CNT_W'(WALKERS)) begin
      cap_written = XL_WALKER_CNT_W'(WALKERS);
    end else if (cap_written == '0) begin
      cap_written = XL_WALKER_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_walker_cap <= XL_WALKER_CNT_W'(WALKERS);
    end else if (pf_reset) begin
      regs_walker_cap <= XL_WALKER_CNT_W'(WALKERS);
    end else if (reg_req_valid_q && reg_req_q.write && cap_hit && reg_req_q.byte_enable[0]) begin
      regs_walker_cap <= cap_written;
    end
  end

  // ===========================================================================
  // Invalidation staging registers
  // ===========================================================================

  logic [         63:0] inv_cmd_q;
  logic [         63:0] inv_addr_q;
  logic [         63:0] inv_len_q;
  logic [         63:0] inv_record_q;
  logic [DISCARD_W-1:0] discarded_q;
  logic [         63:0] inv_cmd_word;
  logic [         63:0] inv_status_word;
  logic [         63:0] record_next;
  logic                 queue_write;

  assign inv_cmd_word = inv_cmd_q & {32'hFFFF_FFFF, 22'd0, 2'b11, 1'b0, 7'h7F};
  assign inv_status_word = {16'd0, discarded_q, 28'd0, inval_regs_free};
  assign record_next = merge(inv_record_q, reg_req_q.wdata, write_mask);
  assign queue_write = reg_req_valid_q && reg_req_q.write && inv_hit && (inv_sel == REG_INV_RECORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_cmd_q    <= '0;
      inv_addr_q   <= '0;
      inv_len_q    <= '0;
      inv_record_q <= '0;
    end else if (pf_reset) begin
      inv_cmd_q    <= '0;
      inv_addr_q   <= '0;
      inv_len_q    <= '0;
      inv_record_q <= '0;
    end else if (reg_req_valid_q && reg_req_q.write && inv_hit) begin
      case (inv_sel)
        REG_INV_CMD:    inv_cmd_q <= merge(inv_cmd_q, reg_req_q.wdata, write_mask);
        REG_INV_ADDR:   inv_addr_q <= merge(inv_addr_q, reg_req_q.wdata, write_mask);
        REG_INV_LEN:    inv_len_q <= merge(inv_len_q, reg_req_q.wdata, write_mask);
        REG_INV_RECORD: inv_record_q <= record_next;
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarded_q <= '0;
    end else if (pf_reset) begin
      discarded_q <= '0;
    end else if (inval_regs_discard && (discarded_q != '1)) begin
      discarded_q <= discarded_q + 1'b1;
    end
  end

  // ===========================================================================
  // Command build
  // ===========================================================================

  // Page bounds saturate at the top of the 3-level range, above which no
  // translation exists.
  logic     [XL_BOUND_W-1:0] start_page;
  logic     [XL_BOUND_W-1:0] length_pages;
  logic     [  XL_BOUND_W:0] range_end;
  inv_cmd_t                  command;

  assign start_page = (inv_addr_q[63:XL_IOVA_TOP] != '0) ? XL_BOUND_MAX :
      {1'b0, inv_addr_q[XL_IOVA_TOP-1:PAGE_SHIFT]};
  assign length_pages = (inv_len_q[63:XL_IOVA_TOP] != '0) ? XL_BOUND_MAX :
      {1'b0, inv_len_q[XL_IOVA_TOP-1:PAGE_SHIFT]};
  assign range_end = {1'b0, start_page} + {1'b0, length_pages};

  always_comb begin
    command        = '0;
    command.func   = inv_cmd_q[FUNC_W-1:0];
    command.cookie = inv_cmd_q[COOKIE_LO+:32];
    command.page   = inv_addr_q;
    command.record = record_next;
    case (inv_cmd_q[CMD_SCOPE_LO+:2])
      2'd0: begin
        command.scope = INV_PAGE;
        command.first = start_page;
        command.limit = start_page + 1'b1;
      end
      2'd1: begin
        command.scope = INV_RANGE;
        command.first = start_page;
        command.limit = (range_end > {1'b0, XL_BOUND_MAX}) ? XL_BOUND_MAX :
            range_end[XL_BOUND_W-1:0];
      end
      default: begin
        command.scope = INV_FUNC;
        command.first = '0;
        command.limit = XL_BOUND_MAX;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_inval_cmd_valid <= 1'b0;
    end else begin
      regs_inval_cmd_valid <= queue_write && !pf_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_write) begin
      regs_inval_cmd <= command;
    end
  end

  // ===========================================================================
  // Read response
  // ===========================================================================

  logic [63:0] read_data;

  always_comb begin
    read_data = '0;
    if (xl_hit) begin
      read_data = xl_ctrl_sel ? ctrl_selected : root_selected;
    end else if (cap_hit) begin
      read_data = 64'(regs_walker_cap);
    end else if (inv_hit) begin
      case (inv_sel)
        REG_INV_CMD:    read_data = inv_cmd_word;
        REG_INV_ADDR:   read_data = inv_addr_q;
        REG_INV_LEN:    read_data = inv_len_q;
        REG_INV_RECORD: read_data = inv_record_q;
        REG_INV_STATUS: read_data = inv_status_word;
        default:        read_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
      reg_mmio_rsp       <= '0;
    end else begin
      reg_mmio_rsp_valid <= reg_req_valid_q && !reg_req_q.write;
      if (reg_req_valid_q && !reg_req_q.write) begin
        reg_mmio_rsp.rdata <= read_data;
      end
    end
  end

endmodule
