// =============================================================================
// hep_queue_mgr_pool_props_bind.sv : simulation bind of the chunk pool
// =============================================================================

bind hep_queue_mgr_ring hep_queue_mgr_pool_props #(
  .RINGS      (RINGS),
  .POOL_CHUNKS(POOL_CHUNKS),
  .SHARED     (SHARED)
) u_props (
  .clk              (clk),
  .rst_n            (rst_n),
  .clear_all        (clear_all),
  .pool_free        (u_select.pool_free_q),
  .pool_avail       (pool_avail),
  .pool_id          (pool_id),
  .pool_take        (pool_take),
  .chunk_valid      ({<<hep_queue_mgr_pkg::CHUNKS_PER_RING{chunk_valid_q}}),
  .chunk_count      ({<<hep_queue_mgr_pkg::RING_COUNT_W{chunk_count_q}}),
  .borrowed         (borrowed_q),
  .chunk_write_valid(chunk_write_valid_q),
  .chunk_write_ring (chunk_write_ring_q),
  .chunk_write_wslot(chunk_write_wslot_q),
  .chunk_write_set  (chunk_write_set_q),
  .map_write_valid  (map_write_valid),
  .map_write_addr   (map_write_addr),
  .map_write_chunk  (map_write_chunk),
  .stage2_valid     (stage2_valid),
  .stage2           (stage2),
  .chunk_free_valid (chunk_free_valid),
  .chunk_free_id    (chunk_free_id),
  .commit_free      (do_commit && chunk_dec),
  .idle_free        (do_idle),
  .stage_ring       (r),
  .stage_wslot      (chunk_dec_wslot),
  .commit_chunk     (op2_q.chunk),
  .stage_count      (view.chunk_count)
);
