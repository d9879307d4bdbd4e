// =============================================================================
// hep_tlp_tx_framer_checker.sv : assertions bound to hep_tlp_tx_framer
// =============================================================================

`ifndef SYNTHESIS

module hep_tlp_tx_framer_checker
  import hep_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               arb_framer_valid_s1,
  input logic               job_push_ready,
  input logic               has_data,
  input logic               gather_push_ready,
  input logic               gather_last,
  input logic               data_pop,
  input logic               data_pop_valid,
  input logic               stream_start,
  input logic               stream_busy_q,
  input logic         [3:0] start_src_beats,
  input logic         [3:0] job_count,
  input logic         [3:0] gather_count,
  input logic         [3:0] data_count,
  input logic               src_tlptx_data_valid[NUM_EGRESS_SRC],
  input egress_data_t       src_tlptx_data      [NUM_EGRESS_SRC],
  input logic               tlptx_src_data_ready[NUM_EGRESS_SRC]
);

  // Queues are sized by the slot count, so a push always finds room
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) arb_framer_valid_s1 |-> job_push_ready);

  a_gather_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_framer_valid_s1 && has_data |-> gather_push_ready);

  // A started TLP has its whole payload gathered
  a_payload_present :
  assert property (@(posedge clk) disable iff (!rst_n) data_pop |-> data_pop_valid);

  a_start_gathered :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_start |-> data_count >= start_src_beats);

  a_gather_behind_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) gather_count <= job_count);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stream_start |-> !stream_busy_q);

  logic [NUM_EGRESS_SRC-1:0] data_ready_vector;

  always_comb begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      data_ready_vector[s] = tlptx_src_data_ready[s];
    end
  end

  a_data_ready_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_ready_vector));

  // The source's last flag agrees with the byte count of its request
  for (genvar s = 0; s < NUM_EGRESS_SRC; s++) begin : g_source
    a_data_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      src_tlptx_data_valid[s] && tlptx_src_data_ready[s] |->
      (src_tlptx_data[s].last == gather_last));

  end

endmodule

bind hep_tlp_tx_framer hep_tlp_tx_framer_checker u_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .arb_framer_valid_s1 (arb_framer_valid_s1),
  .job_push_ready      (job_push_ready),
  .has_data            (has_data),
  .gather_push_ready   (gather_push_ready),
  .gather_last         (gather_last),
  .data_pop            (data_pop),
  .data_pop_valid      (data_pop_valid),
  .stream_start        (stream_start),
  .stream_busy_q       (stream_busy_q),
  .start_src_beats     (job_head.src_beats),
  .job_count           (4'(job_count)),
  .gather_count        (4'(gather_count)),
  .data_count          (4'(data_count)),
  .src_tlptx_data_valid(src_tlptx_data_valid),
  .src_tlptx_data      (src_tlptx_data),
  .tlptx_src_data_ready(tlptx_src_data_ready)
);

`endif
