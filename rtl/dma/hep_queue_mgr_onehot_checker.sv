// =============================================================================
// hep_queue_mgr_onehot_checker.sv : picks taken by an AND-OR select
// =============================================================================

module hep_queue_mgr_onehot_checker #(
  parameter int WIDTH = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic [WIDTH-1:0] pick
);

  // An AND-OR select merges the entries of a pick with two bits set
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));

endmodule

bind hep_queue_mgr_handout hep_queue_mgr_onehot_checker #(
  .WIDTH(WAIT_ENTRIES)
) u_oldest_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .pick (oldest)
);

bind hep_queue_mgr_fetch hep_queue_mgr_onehot_checker #(
  .WIDTH(READ_SLOTS)
) u_done_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .pick (done_match)
);

bind hep_queue_mgr_retire hep_queue_mgr_onehot_checker #(
  .WIDTH(READ_SLOTS)
) u_wake_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .pick (wake_ready)
);
