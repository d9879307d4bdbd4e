// =============================================================================
// hep_dma_tx_stream_checker.sv : assertions bound to hep_dma_tx_stream
// =============================================================================

`ifndef SYNTHESIS

module hep_dma_tx_stream_checker (
  input logic clk,
  input logic rst_n,
  input logic queue_valid,
  input logic queue_pop,
  input logic queue_last
);

  // ===========================================================================
  // Frame in flight on the port
  // ===========================================================================

  logic frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (queue_pop) begin
      frame_open_q <= !queue_last;
    end
  end

  // A frame can be offered before its last beat is queued. From its first
  // beat on, the beat queue must hold the next beat in every cycle until the
  // last one leaves.
  a_frame_queue_not_dry :
  assert property (@(posedge clk) disable iff (!rst_n) frame_open_q |-> queue_valid);

endmodule

bind hep_dma_tx_stream hep_dma_tx_stream_checker u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .queue_valid(queue_valid),
  .queue_pop  (queue_pop),
  .queue_last (queue_beat.last)
);

`endif
