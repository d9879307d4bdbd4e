// =============================================================================
// hep_irq_order_props_bind.sv : simulation bind of the MSI-X message order
// =============================================================================

bind hep_irq hep_irq_order_props #(
  .WATCH_ALL(1'b1)
) u_props (
  .clk           (clk),
  .rst_n         (rst_n),
  .event_taken   (moderation_valid && moderation_ready),
  .event_index   (moderation_index),
  .close_set     (event_set),
  .pick_valid    (engine_pick),
  .pick_index    (pick_index),
  .withdraw_valid(engine_withdraw),
  .message_accept(message_granted),
  .message_index (engine_index_q),
  .watch_entry_i ('0)
);
