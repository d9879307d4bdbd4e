// =============================================================================
// hep_macro_model_1r1w.sv : simulation model of a one-read one-write register file
// =============================================================================

module hep_macro_model_1r1w #(
  parameter  int unsigned DEPTH      = 64,
  parameter  int unsigned WIDTH      = 8,
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  rclk,
  input  logic                  ren_in,
  input  logic [ADDR_WIDTH-1:0] raddr_in,
  output logic [     WIDTH-1:0] rdata_out,
  input  logic                  wclk,
  input  logic                  wen_in,
  input  logic [ADDR_WIDTH-1:0] waddr_in,
  input  logic [     WIDTH-1:0] wdata_in,
  input  logic [     WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] array_q[DEPTH];

  // Read port
  always @(posedge rclk) begin
    if (ren_in === 1'b0) begin
      rdata_out <= 'x;
    end else if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= array_q[raddr_in];
    end else begin
      rdata_out <= 'x;
      $error("%m: unknown read control (ren_in %b, raddr_in %h)", ren_in, raddr_in);
    end
  end

  // Write port; the read above samples the array before this update lands
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      array_q[waddr_in] <= (array_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      $error("%m: unknown write control (wen_in %b, waddr_in %h)", wen_in, waddr_in);
    end
  end

  function automatic logic [WIDTH-1:0] wd_mask(logic [WIDTH-1:0] data, logic [WIDTH-1:0] mask);
    return data & mask;
  endfunction

endmodule
