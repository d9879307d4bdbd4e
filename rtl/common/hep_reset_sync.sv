// =============================================================================
// hep_reset_sync.sv : reset synchronizer, asynchronous assert, synchronous release
// =============================================================================

module hep_reset_sync (
  input  logic clk,
  input  logic rst_n,
  output logic rst_sync_n_o,
  output logic rst_ready_o
);

  logic [1:0] sync_q;
  logic       ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Replica of the last stage for the block's ready outputs, which must not
  // wait behind the buffer tree of the reset net
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= sync_q[0];
    end
  end

  assign rst_sync_n_o = sync_q[1];
  assign rst_ready_o  = ready_q;

endmodule
