// =============================================================================
// hep_cpl_tracker_props_bind.sv : simulation bind of the tag properties
// =============================================================================

// Tag 80 is the first descriptor tag, the one the late completion test reuses
bind hep_cpl_tracker hep_cpl_tracker_props #(
  .TAGS   (TAGS),
  .TX_TAGS(TX_TAGS),
  .TIMER_W(TIMER_W)
) u_props (
  .clk               (clk),
  .rst_n             (rst_n),
  .pf_reset          (pf_reset),
  .alloc_grant       (alloc_grant),
  .alloc_tag         (cpl_client_alloc_tag),
  .done_valid        (cpl_client_done_valid),
  .done              (cpl_client_done),
  .finish_now        (finish_now),
  .finish_tag        (finish_tag),
  .finish_status     (finish_status),
  .finish_orphan     (finish_orphan),
  .retire_any        (retire_any),
  .retire_tag        (hep_pkg::TAG_W'(retire_tag)),
  .back_retire       (back_retire),
  .back_tag          (hep_pkg::TAG_W'(back_tag_q)),
  .back_valid        (back_valid_q),
  .back_allocated    (tag_q[back_tag_q].allocated),
  .back_expecting    (tag_q[back_tag_q].expecting),
  .back_released     (tag_q[back_tag_q].released),
  .back_orphan       (tag_q[back_tag_q].orphan),
  .watch_allocated   (tag_q[80].allocated),
  .watch_expecting   (tag_q[80].expecting),
  .watch_report_held (report_held_q[80]),
  .sent_notice       (tlptx_cpl_sent_valid && tlptx_cpl_sent_tag == hep_pkg::TAG_W'(80)),
  .drop_notice       (tlptx_cpl_drop_valid && tlptx_cpl_drop_tag == hep_pkg::TAG_W'(80)),
  .cpl_sop           (sop),
  .cpl_tag           (hdr_tag),
  .cpl_accept        (cpl_accept),
  .cpl_unexpected    (cpl_unexpected),
  .tag_free          (tag_free_q),
  .quarantine        (quarantine_q),
  .timeout           (timeout_q),
  .watch_tag_i       (hep_pkg::TAG_W'(80))
);
