// =============================================================================
// hep_queue_mgr_order_props_bind.sv : simulation bind of the writeback order
// =============================================================================

bind hep_queue_mgr_wb hep_queue_mgr_order_props #(
  .BOUND    (4095),
  .WATCH_ALL(1'b1)
) u_props (
  .clk           (clk),
  .rst_n         (rst_n),
  .clear_all     (clear_all),
  .quiesce_req   (quiesce_req),
  .bus_master    (bus_master),
  .record_taken  (record_take && record_avail),
  .record_id     (record_id),
  .load_valid    (wb_rec_valid),
  .load          (wb_rec),
  .fault_valid   (xrsp_mine && xlate_rsp.status != hep_pkg::XL_OK),
  .fault_record  (xrsp_record),
  .request_valid (mwr_valid),
  .request_ready (mwr_ready),
  .request_record(egress_record_q),
  .request_func  (mwr.func),
  .request_bytes (mwr.byte_count),
  .commit_valid  (commit_valid),
  .commit        (commit),
  .commit_take   (commit_take),
  .xreq_request  (xreq_request),
  .xreq_start    (xreq_load),
  .xreq_record   (xreq_pick),
  .send_request  (send_request),
  .send_start    (payload_read),
  .send_record   (send_pick),
  .watch_record_i('0)
);
