// =============================================================================
// hep_queue_mgr_event_props_bind.sv : simulation bind of ring stage events
// =============================================================================

bind hep_queue_mgr_ring hep_queue_mgr_event_props u_props (
  .clk         (clk),
  .rst_n       (rst_n),
  .clear_all   (clear_all),
  .commit_taken(commit_valid && commit_take),
  .commit      (commit),
  .retire_taken(retire_valid && retire_take),
  .retire_error(retire.error),
  .event_valid (irq_push_valid),
  .irq_event   (irq_push)
);
