// =============================================================================
// hep_dma_tx_chunk_pool.sv : free list of frame-buffer chunks
// =============================================================================

module hep_dma_tx_chunk_pool #(
  parameter  int unsigned CHUNKS  = 128,
  localparam int unsigned INDEX_W = $clog2(CHUNKS),
  localparam int unsigned COUNT_W = $clog2(CHUNKS + 1)
) (
  input logic clk,
  input logic rst_n,

  // Chunks promised to an admitted frame, taken from the list later
  input  logic               reserve_valid,
  input  logic [COUNT_W-1:0] reserve_count,
  output logic [COUNT_W-1:0] free_count,

  // Head of the list
  input  logic               take_valid,
  output logic [INDEX_W-1:0] take_chunk,

  // Chunk returned
  input logic               give_valid,
  input logic [INDEX_W-1:0] give_chunk
);

  // ===========================================================================
  // List
  // ===========================================================================

  // The list starts full, holding every chunk in order
  logic [INDEX_W-1:0] entry_q  [CHUNKS];
  logic [INDEX_W-1:0] head_q;
  logic [INDEX_W-1:0] tail_q;
  logic [COUNT_W-1:0] listed_q;
  logic [COUNT_W-1:0] free_q;

  assign take_chunk = entry_q[head_q];
  assign free_count = free_q;

  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(CHUNKS - 1)) ? '0 : index + 1'b1;
  endfunction

  for (genvar e = 0; e < CHUNKS; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[e] <= INDEX_W'(e);
      end else if (give_valid && tail_q == INDEX_W'(e)) begin
        entry_q[e] <= give_chunk;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      listed_q <= COUNT_W'(CHUNKS);
      free_q   <= COUNT_W'(CHUNKS);
    end else begin
      if (take_valid) begin
        head_q <= step(head_q);
      end
      if (give_valid) begin
        tail_q <= step(tail_q);
      end
      listed_q <= listed_q + COUNT_W'(give_valid) - COUNT_W'(take_valid);
      free_q   <= free_q + COUNT_W'(give_valid) - (reserve_valid ? reserve_count : '0);
    end
  end

endmodule
