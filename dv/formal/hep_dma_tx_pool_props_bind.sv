// =============================================================================
// hep_dma_tx_pool_props_bind.sv : simulation bind of the frame-buffer pool
// =============================================================================

bind hep_dma_tx_chunk_pool hep_dma_tx_pool_props #(
  .CHUNKS(CHUNKS)
) u_props (
  .clk          (clk),
  .rst_n        (rst_n),
  .reserve_valid(reserve_valid),
  .reserve_count(reserve_count),
  .take_valid   (take_valid),
  .take_chunk   (take_chunk),
  .give_valid   (give_valid),
  .give_chunk   (give_chunk),
  .entries      ({<<INDEX_W{entry_q}}),
  .head         (head_q),
  .tail         (tail_q),
  .listed       (listed_q),
  .free         (free_q)
);
