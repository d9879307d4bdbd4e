// =============================================================================
// hep_tlp_rx_cpl_checker.sv : assertions bound to hep_tlp_rx_cpl
// =============================================================================

`ifndef SYNTHESIS

module hep_tlp_rx_cpl_checker
  import hep_pkg::*;
(
  input logic           clk,
  input logic           rst_n,
  input logic           beat_push,
  input logic           beat_push_ready,
  input logic           group_end,
  input logic           verdict_push_ready,
  input logic           verdict_pop,
  input logic           verdict_pop_valid,
  input logic     [2:0] verdict_count,
  input logic           tlprx_cpl_valid,
  input logic           cpl_sop,
  input logic           cpl_eop,
  input logic     [2:0] beat_count,
  input cpl_hdr_t       tlprx_cpl_hdr
);

  logic out_inside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_inside_q <= 1'b0;
    end else if (tlprx_cpl_valid) begin
      out_inside_q <= !cpl_eop;
    end
  end

  // The hold queues are sized for one completion of the largest payload
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_push_ready);

  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_push && group_end |-> verdict_push_ready);

  // One completion of five beats at most is held undecided
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beat_count <= 3'd5);

  a_verdicts_behind_beats :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_count <= beat_count);

  a_verdict_present :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_pop |-> verdict_pop_valid);

  // Beats reach the tracker framed, one completion after another
  a_out_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlprx_cpl_valid |-> (cpl_sop == !out_inside_q));

  a_out_header_known :
  assert property (@(posedge clk) disable iff (!rst_n) tlprx_cpl_valid && cpl_sop |-> !$isunknown(
    tlprx_cpl_hdr
  ));

endmodule

bind hep_tlp_rx_cpl hep_tlp_rx_cpl_checker u_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .beat_push         (beat_push),
  .beat_push_ready   (beat_push_ready),
  .group_end         (group_end),
  .verdict_push_ready(verdict_push_ready),
  .verdict_pop       (verdict_pop),
  .verdict_pop_valid (verdict_pop_valid),
  .verdict_count     (3'(verdict_count)),
  .tlprx_cpl_valid   (tlprx_cpl_valid),
  .cpl_sop           (tlprx_cpl_beat.sop),
  .cpl_eop           (tlprx_cpl_beat.eop),
  .beat_count        (3'(beat_count)),
  .tlprx_cpl_hdr     (tlprx_cpl_hdr)
);

`endif
