// =============================================================================
// hep_dma_rx_order_props_bind.sv : simulation bind of the RX write order
// =============================================================================

bind hep_dma_rx hep_dma_rx_order_props #(
  .CONTEXTS (CONTEXTS),
  .IN_FLIGHT(CONTEXTS * hep_dma_rx_pkg::CTX_TLPS_MAX),
  .WATCH_ALL(1'b1)
) u_props (
  .clk           (clk),
  .rst_n         (rst_n),
  .pick_valid    (sched_pick),
  .pick_ctx      (sched_grant_ctx),
  .request_accept(dmarx_tlptx_req_valid && tlptx_dmarx_req_ready),
  .request_ctx   (issue_head_ctx),
  .data_accept   (dmarx_tlptx_data_valid && tlptx_dmarx_data_ready),
  .data_last     (dmarx_tlptx_data.last),
  .finish_valid  (finish_from_ctx),
  .finish_ctx    (finish_grant_ctx),
  .watch_ctx_i   ('0)
);
