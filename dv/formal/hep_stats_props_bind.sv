// =============================================================================
// hep_stats_props_bind.sv : simulation bind of the counter properties
// =============================================================================

bind hep_stats hep_stats_props u_props (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg_func_ctrl        (cfg_func_ctrl),
  .src_stats_count_valid(src_stats_count_valid),
  .src_stats_count      (src_stats_count),
  .stats_src_count_ready(stats_src_count_ready),
  .mmio_reg_req         (mmio_reg_req),
  .mmio_reg_req_valid   (mmio_reg_req_valid),
  .reg_mmio_rsp         (reg_mmio_rsp),
  .snap_take            (snap_take),
  .snap_request         (snap_request),
  .snap_done_q          (snap_done_q),
  .snap_func_q          (snap_func_q),
  .slot_s4_snapshot     (slot_s4.valid && slot_s4.snapshot),
  .slot_s4_func         (slot_s4.func),
  .row_s4               (row_s4),
  .watch_func_i         (hep_pkg::FUNC_W'(0)),
  .watch_counter_i      (hep_pkg::CNT_RX_DELIVERED)
);
