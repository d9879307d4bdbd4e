// =============================================================================
// hep_mmio_checker.sv : assertions bound to hep_mmio
// =============================================================================

`ifndef SYNTHESIS

module hep_mmio_checker
  import hep_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input func_ctrl_t                  cfg_func_ctrl,
  input logic         [NUM_FUNC-1:0] mmio_cfg_quiesce_ack,
  input logic         [NUM_FUNC-1:0] mmio_cfg_reset_ack,
  input logic                        mmio_tlptx_req_valid,
  input egress_req_t                 mmio_tlptx_req,
  input logic                        tlptx_mmio_req_ready,
  input logic                        mmio_tlptx_data_valid,
  input egress_data_t                mmio_tlptx_data,
  input logic                        tlptx_mmio_data_ready,
  input logic                        mmio_tlprx_np_done,
  input logic                        mmio_irq_event_valid,
  input irq_event_t                  mmio_irq_event,
  input logic                        irq_mmio_event_ready,
  input logic                        mmio_reg_req_valid   [NUM_REG_TARGETS],
  input logic                        reg_mmio_rsp_valid   [NUM_REG_TARGETS],
  input logic                        write_push,
  input logic                        write_push_ready,
  input logic         [         4:0] write_count,
  input logic                        read_push,
  input logic                        read_push_ready,
  input logic         [         3:0] read_count,
  input logic                        cpl_push,
  input logic                        cpl_push_ready,
  input logic         [         3:0] cpl_count,
  input logic                        read_busy,
  input logic                        out_valid,
  input logic                        rsp_timeout,
  input reg_target_e                 read_target,
  input logic                        cpl_drop,
  input logic                        read_head_valid,
  input logic         [         8:0] writes_ahead
);

  logic [NUM_REG_TARGETS-1:0] req_valid;
  logic [NUM_REG_TARGETS-1:0] rsp_valid;

  always_comb begin
    for (int target = 0; target < NUM_REG_TARGETS; target++) begin
      req_valid[target] = mmio_reg_req_valid[target];
      rsp_valid[target] = reg_mmio_rsp_valid[target];
    end
  end

  // ===========================================================================
  // Egress and interrupt handshakes
  // ===========================================================================

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_tlptx_req_valid && !tlptx_mmio_req_ready |=>
      mmio_tlptx_req_valid && $stable(
    mmio_tlptx_req
  ));

  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_tlptx_data_valid && !tlptx_mmio_data_ready |=>
      mmio_tlptx_data_valid && $stable(
    mmio_tlptx_data
  ));

  a_data_after_cpld :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_tlptx_req_valid && tlptx_mmio_req_ready |=> mmio_tlptx_data_valid);

  a_only_cpld :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_tlptx_req_valid |-> (mmio_tlptx_req.kind == EG_CPL_D) &&
      (mmio_tlptx_req.byte_count inside {BYTE_COUNT_W'(4), BYTE_COUNT_W'(8)}));

  a_no_cpl_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_tlptx_req_valid |-> !cfg_func_ctrl.quiesced[mmio_tlptx_req.func]);

  // One credit back for every completion sent or dropped
  a_np_done :
  assert property (@(posedge clk) disable iff (!rst_n) mmio_tlprx_np_done == $past(
    (mmio_tlptx_req_valid && tlptx_mmio_req_ready) || cpl_drop
  ));

  a_irq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_irq_event_valid && !irq_mmio_event_ready |=>
      mmio_irq_event_valid && $stable(
    mmio_irq_event
  ));

  // ===========================================================================
  // Queues
  // ===========================================================================

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_push_ready);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_push_ready);

  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> cpl_push_ready);

  // The write backlog stays within the reads queued ahead of it
  a_write_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) write_count <= 5'(NP_REQ_MAX + 1));

  // Writes that passed the head read stay within the range of the sequence
  a_write_seq_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_head_valid |-> ($signed(
    writes_ahead
  ) <= 16) && ($signed(
    writes_ahead
  ) > -200));

  a_np_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(read_count) + 32'(read_busy) + 32'(cpl_push) + 32'(cpl_count) + 32'(out_valid) <=
      NP_REQ_MAX);

  // ===========================================================================
  // Register bus
  // ===========================================================================

  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid));

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_timeout);

  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_valid & ~(read_busy ? (NUM_REG_TARGETS'(1) << read_target) : '0)) == '0);

  // ===========================================================================
  // Function reset
  // ===========================================================================

  a_quiesce_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
    mmio_cfg_quiesce_ack & cfg_func_ctrl.quiesce_req
  ) & cfg_func_ctrl.quiesce_req & ~mmio_cfg_quiesce_ack) == '0);

  a_quiesce_ack_under_request :
  assert property (@(posedge clk) disable iff (!rst_n) (mmio_cfg_quiesce_ack & ~$past(
    cfg_func_ctrl.quiesce_req
  )) == '0);

  a_reset_ack_under_request :
  assert property (@(posedge clk) disable iff (!rst_n) mmio_cfg_reset_ack == $past(
    cfg_func_ctrl.reset_req
  ));

endmodule

bind hep_mmio hep_mmio_checker u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg_func_ctrl        (cfg_func_ctrl),
  .mmio_cfg_quiesce_ack (mmio_cfg_quiesce_ack),
  .mmio_cfg_reset_ack   (mmio_cfg_reset_ack),
  .mmio_tlptx_req_valid (mmio_tlptx_req_valid),
  .mmio_tlptx_req       (mmio_tlptx_req),
  .tlptx_mmio_req_ready (tlptx_mmio_req_ready),
  .mmio_tlptx_data_valid(mmio_tlptx_data_valid),
  .mmio_tlptx_data      (mmio_tlptx_data),
  .tlptx_mmio_data_ready(tlptx_mmio_data_ready),
  .mmio_tlprx_np_done   (mmio_tlprx_np_done),
  .mmio_irq_event_valid (mmio_irq_event_valid),
  .mmio_irq_event       (mmio_irq_event),
  .irq_mmio_event_ready (irq_mmio_event_ready),
  .mmio_reg_req_valid   (mmio_reg_req_valid),
  .reg_mmio_rsp_valid   (reg_mmio_rsp_valid),
  .write_push           (write_push),
  .write_push_ready     (write_push_ready),
  .write_count          (write_count),
  .read_push            (read_push),
  .read_push_ready      (read_push_ready),
  .read_count           (read_count),
  .cpl_push             (cpl_push_q),
  .cpl_push_ready       (cpl_push_ready),
  .cpl_count            (cpl_count),
  .read_busy            (read_busy_q),
  .out_valid            (out_valid_q),
  .rsp_timeout          (rsp_timeout),
  .read_target          (read_ctx_q.target),
  .cpl_drop             (cpl_drop),
  .read_head_valid      (read_pop_valid),
  .writes_ahead         (writes_ahead)
);

`endif
