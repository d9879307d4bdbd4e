// =============================================================================
// hep_cpl_tracker_props_bind.sv : simulation bind of the tag properties
// =============================================================================

bind hep_cpl_tracker hep_cpl_tracker_props u_props (
  .clk        (clk),
  .rst_n      (rst_n),
  .pf_reset   (pf_reset),
  .alloc_ready(cpl_client_alloc_ready),
  .alloc_tag  (cpl_client_alloc_tag),
  .done_valid (cpl_client_done_valid),
  .done       (cpl_client_done),
  .finish_now (finish_now),
  .finish_tag (finish_tag),
  .retire_any (retire_any),
  .retire_tag (retire_tag),
  .watch_tag_i(hep_pkg::TAG_INDEX_W'(112))
);
