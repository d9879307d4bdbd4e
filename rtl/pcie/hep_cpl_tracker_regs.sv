// =============================================================================
// hep_cpl_tracker_regs.sv : completion tracker registers
// =============================================================================

module hep_cpl_tracker_regs
  import hep_pkg::*;
#(
  parameter int TAGS    = NUM_TAGS,
  parameter int TIMER_W = 32
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   pf_reset,
  input  logic     [   TAGS-1:0] tag_free_i,
  input  logic                   unexpected_i,
  output logic     [TIMER_W-1:0] timeout_o,
  input  reg_req_t               mmio_reg_req,
  input  logic                   mmio_reg_req_valid,
  output logic                   reg_mmio_rsp_valid,
  output reg_rsp_t               reg_mmio_rsp
);

  localparam logic [7:0] REG_TIMEOUT = 8'h00;
  localparam logic [7:0] REG_STATUS = 8'h08;

  logic [TIMER_W-1:0] timeout_q;
  logic [       15:0] unexpected_count_q;
  logic               reg_write;
  logic               reg_read;
  logic [        7:0] tags_in_use;

  assign reg_write = mmio_reg_req_valid && mmio_reg_req.write && !mmio_reg_req.vf_bar;
  assign reg_read  = mmio_reg_req_valid && !mmio_reg_req.write;
  assign timeout_o = timeout_q;

  always_comb begin
    tags_in_use = '0;
    for (int t = 0; t < TAGS; t++) begin
      tags_in_use = tags_in_use + 8'(!tag_free_i[t]);
    end
  end

  // A reduced timer keeps the low bits of the register
  logic [31:0] timeout_write;

  always_comb begin
    timeout_write = 32'(timeout_q);
    for (int b = 0; b < 4; b++) begin
      if (mmio_reg_req.byte_enable[b]) timeout_write[b*8+:8] = mmio_reg_req.wdata[b*8+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= TIMER_W'(CPL_TIMEOUT_DEFAULT);
    end else if (pf_reset) begin
      timeout_q <= TIMER_W'(CPL_TIMEOUT_DEFAULT);
    end else if (reg_write && mmio_reg_req.offset[7:0] == REG_TIMEOUT) begin
      timeout_q <= TIMER_W'(timeout_write);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexpected_count_q <= '0;
    end else if (unexpected_i) begin
      unexpected_count_q <= unexpected_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      reg_mmio_rsp_valid <= reg_read;
    end
  end

  always_ff @(posedge clk) begin
    reg_mmio_rsp.rdata <= '0;
    if (!mmio_reg_req.vf_bar) begin
      case (mmio_reg_req.offset[7:0])
        REG_TIMEOUT: reg_mmio_rsp.rdata <= 64'(timeout_q);
        REG_STATUS:  reg_mmio_rsp.rdata <= {16'b0, unexpected_count_q, 24'b0, tags_in_use};
        default:     reg_mmio_rsp.rdata <= '0;
      endcase
    end
  end

endmodule
