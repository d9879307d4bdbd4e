// =============================================================================
// hep_queue_mgr_wb_checker.sv : pin handles of the writeback records
// =============================================================================

module hep_queue_mgr_wb_checker
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic [WB_RECORDS-1:0] handle_follows,
  input logic [WB_RECORDS-1:0] unpin_q
);

  // A handle that follows the translation port is never one still to release
  assert_handle_kept_for_release :
  assert property (@(posedge clk) disable iff (!rst_n) (handle_follows & unpin_q) == '0);

endmodule

bind hep_queue_mgr_wb hep_queue_mgr_wb_checker u_wb_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .handle_follows(handle_follows),
  .unpin_q       (unpin_q)
);
