// =============================================================================
// hep_dma_tx_pool_formal.sv : formal harness of the frame-buffer chunk pool
// =============================================================================

module hep_dma_tx_pool_formal #(
  parameter  int CHUNKS  = 8,
  localparam int INDEX_W = $clog2(CHUNKS),
  localparam int COUNT_W = $clog2(CHUNKS + 1)
) (
  input logic               clk,
  input logic               reserve_valid,
  input logic [COUNT_W-1:0] reserve_count,
  input logic               take_valid,
  input logic               give_valid,
  input logic [INDEX_W-1:0] give_chunk
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic [COUNT_W-1:0] free_count;
  logic [INDEX_W-1:0] take_chunk;

  hep_dma_tx_chunk_pool #(
    .CHUNKS(CHUNKS)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .reserve_valid(reserve_valid),
    .reserve_count(reserve_count),
    .free_count   (free_count),
    .take_valid   (take_valid),
    .take_chunk   (take_chunk),
    .give_valid   (give_valid),
    .give_chunk   (give_chunk)
  );

  hep_dma_tx_pool_props #(
    .CHUNKS    (CHUNKS),
    .ASSUME_ENV(1'b1)
  ) u_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .reserve_valid(reserve_valid),
    .reserve_count(reserve_count),
    .take_valid   (take_valid),
    .take_chunk   (take_chunk),
    .give_valid   (give_valid),
    .give_chunk   (give_chunk),
    .entries      ({<<INDEX_W{dut.entry_q}}),
    .head         (dut.head_q),
    .tail         (dut.tail_q),
    .listed       (dut.listed_q),
    .free         (free_count)
  );

endmodule
