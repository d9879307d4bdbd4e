// =============================================================================
// hep_port_regs.sv : buffer share registers and reset acknowledges
// =============================================================================

module hep_port_regs
  import hep_pkg::*;
  import hep_port_pkg::*;
#(
  parameter int FUNCS = NUM_FUNC
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  reg_req_t                    mmio_reg_req,
  input  logic                        mmio_reg_req_valid,
  output logic                        reg_mmio_rsp_valid,
  output reg_rsp_t                    reg_mmio_rsp,
  input  func_ctrl_t                  cfg_func_ctrl,
  output logic       [  NUM_FUNC-1:0] port_cfg_quiesce_ack,
  output logic       [  NUM_FUNC-1:0] port_cfg_reset_ack,
  input  logic       [PB_COUNT_W-1:0] blocks_in_use,
  output logic       [PB_COUNT_W-1:0] pb_cap              [FUNCS]
);

  // Offsets inside the port's 32 KB region
  localparam logic [14:3] PB_CAP_QWORD = 12'h000;
  localparam logic [14:3] PB_STATUS_QWORD = 12'h080;
  localparam int CAP_INDEX_W = $clog2(FUNCS);

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [      14:3] local_qword;
  logic              cap_hit;
  logic              status_hit;
  logic [FUNC_W-1:0] cap_index;
  logic              pf_reset;

  assign local_qword = mmio_reg_req.offset[14:3];
  assign cap_index = local_qword[3+:FUNC_W];
  assign cap_hit     = !mmio_reg_req.vf_bar && (local_qword[14:10] == PB_CAP_QWORD[14:10]) &&
      (cap_index < FUNC_W'(FUNCS));
  assign status_hit = !mmio_reg_req.vf_bar && (local_qword == PB_STATUS_QWORD);
  assign pf_reset = cfg_func_ctrl.reset_req[PF_FUNC];

  // ===========================================================================
  // PB_CAP
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        pb_cap[f] <= PB_COUNT_W'(PB_CAP_RESET);
      end
    end else if (pf_reset) begin
      for (int f = 0; f < FUNCS; f++) begin
        pb_cap[f] <= PB_COUNT_W'(PB_CAP_RESET);
      end
    end else if (mmio_reg_req_valid && mmio_reg_req.write && cap_hit) begin
      if (mmio_reg_req.byte_enable[0]) begin
        pb_cap[cap_index[CAP_INDEX_W-1:0]][7:0] <= mmio_reg_req.wdata[7:0];
      end
      if (mmio_reg_req.byte_enable[1]) begin
        pb_cap[cap_index[CAP_INDEX_W-1:0]][8] <= mmio_reg_req.wdata[8];
      end
    end
  end

  // ===========================================================================
  // Read response
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      reg_mmio_rsp_valid <= mmio_reg_req_valid && !mmio_reg_req.write;
    end
  end

  // Shares padded to the whole function index range
  localparam int FUNC_SPAN = 1 << FUNC_W;

  logic [PB_COUNT_W-1:0] cap_view[FUNC_SPAN];

  for (genvar f = 0; f < FUNC_SPAN; f++) begin : g_view
    if (f < FUNCS) begin : g_real
      assign cap_view[f] = pb_cap[f];
    end else begin : g_pad
      assign cap_view[f] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (mmio_reg_req_valid && !mmio_reg_req.write) begin
      reg_mmio_rsp.rdata <= '0;
      if (cap_hit) begin
        reg_mmio_rsp.rdata[PB_COUNT_W-1:0] <= cap_view[cap_index];
      end else if (status_hit) begin
        reg_mmio_rsp.rdata[PB_COUNT_W-1:0] <= blocks_in_use;
      end
    end
  end

  // ===========================================================================
  // Function resets
  // ===========================================================================

  // The port starts no work for a function, so both acknowledges follow at
  // once. The share counters track blocks still held and are never cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_cfg_quiesce_ack <= '0;
      port_cfg_reset_ack   <= '0;
    end else begin
      port_cfg_quiesce_ack <= cfg_func_ctrl.quiesce_req;
      port_cfg_reset_ack   <= cfg_func_ctrl.reset_req;
    end
  end

endmodule
