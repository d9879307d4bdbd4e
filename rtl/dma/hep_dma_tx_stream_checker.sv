// =============================================================================
// hep_dma_tx_stream_checker.sv : assertions bound to hep_dma_tx_stream
// =============================================================================

`ifndef SYNTHESIS

module hep_dma_tx_stream_checker
  import hep_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic       reading,
  input logic [9:0] read_length,
  input logic [5:0] read_skip,
  input logic       queue_valid,
  input logic       queue_pop,
  input logic       queue_last
);

  // ===========================================================================
  // Read span
  // ===========================================================================

  // The line index of a read is three bits wide, so a read that reached a
  // ninth line would wrap onto its first
  a_read_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading |-> read_length != '0
      && 11'(read_length) + 11'(read_skip) <= 11'(READ_LINES_MAX * LINE_BYTES));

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
  .reading    (state_q == STREAM_LINES),
  .read_length(chain_length),
  .read_skip  (skip_q),
  .queue_valid(queue_valid),
  .queue_pop  (queue_pop),
  .queue_last (queue_beat.last)
);

`endif
