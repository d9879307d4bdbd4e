// =============================================================================
// hep_macro_model_sp.sv : simulation model of a single-port SRAM macro
// =============================================================================

module hep_macro_model_sp #(
  parameter  int unsigned DEPTH      = 64,
  parameter  int unsigned WIDTH      = 8,
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  clk,
  input  logic                  ce_in,
  input  logic                  we_in,
  input  logic [ADDR_WIDTH-1:0] addr_in,
  input  logic [     WIDTH-1:0] wd_in,
  output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] array_q[DEPTH];

  // Output is unknown after a write or an idle cycle, so that a user who reads
  // rd_out outside the cycle after a read sees x.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      array_q[addr_in] <= wd_in;
      rd_out           <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= array_q[addr_in];
    end else begin
      rd_out <= 'x;
      $error("%m: unknown control (ce_in %b, we_in %b, addr_in %h)", ce_in, we_in, addr_in);
    end
  end

endmodule
