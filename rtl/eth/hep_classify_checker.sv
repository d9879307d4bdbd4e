// =============================================================================
// hep_classify_checker.sv : assertions bound to hep_classify
// =============================================================================

`ifndef SYNTHESIS

module hep_classify_checker
  import hep_pkg::*;
#(
  parameter bit ACL_EN = 1
) (
  input logic                            clk,
  input logic                            rst_n,
  input func_ctrl_t                      cfg_func_ctrl,
  input logic       [ NUM_FUNC-1:0]      cls_cfg_quiesce_ack,
  input logic       [ NUM_FUNC-1:0]      cls_cfg_reset_ack,
  input logic                            parser0_cls_key_valid,
  input logic                            parser1_cls_key_valid,
  input logic       [NUM_PORTS-1:0]      key_push_ready,
  input logic       [NUM_PORTS-1:0][3:0] key_count,
  input logic       [          4:0]      context_count,
  input logic       [          4:0]      flow_count,
  input logic       [          4:0]      acl_count,
  input logic                            cls_port0_verdict_valid,
  input logic                            cls_port1_verdict_valid,
  input logic                            cls_flow_lookup_valid,
  input flow_key_t                       cls_flow_lookup_key,
  input logic                            flow_cls_lookup_ready,
  input logic                            flow_cls_rsp_valid,
  input logic                            flow_push_ready,
  input logic                            cls_acl_lookup_valid,
  input logic                            s2_valid,
  input logic       [          1:0]      lookup_count,
  input logic                            acl_cls_rsp_valid,
  input logic                            acl_push_ready,
  input logic                            mmio_reg_req_valid,
  input logic                            mmio_reg_req_write,
  input logic                            reg_mmio_rsp_valid
);

  logic register_read;

  assign register_read = mmio_reg_req_valid && !mmio_reg_req_write;

  // Control known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {
      cls_port0_verdict_valid,
      cls_port1_verdict_valid,
      cls_flow_lookup_valid,
      cls_acl_lookup_valid,
      reg_mmio_rsp_valid,
      cls_cfg_quiesce_ack,
      cls_cfg_reset_ack
    }
  ));

  // Key and response FIFOs never refuse
  a_key0_room :
  assert property (@(posedge clk) disable iff (!rst_n) parser0_cls_key_valid |-> key_push_ready[0]);

  a_key1_room :
  assert property (@(posedge clk) disable iff (!rst_n) parser1_cls_key_valid |-> key_push_ready[1]);

  a_flow_room :
  assert property (@(posedge clk) disable iff (!rst_n) flow_cls_rsp_valid |-> flow_push_ready);

  if (ACL_EN) begin : g_acl
    a_acl_room :
    assert property (@(posedge clk) disable iff (!rst_n) acl_cls_rsp_valid |-> acl_push_ready);
  end else begin : g_no_acl
    a_acl_absent :
    assert property (@(posedge clk) disable iff (!rst_n)
      (acl_count == '0) && acl_push_ready && !acl_cls_rsp_valid);
  end

  // Responses never outnumber the lookups waiting for them
  a_flow_behind :
  assert property (@(posedge clk) disable iff (!rst_n) flow_count <= context_count);

  // The keys in stage 2 may have their ACL responses before their contexts
  // are pushed
  a_acl_behind :
  assert property (@(posedge clk) disable iff (!rst_n) acl_count <= context_count + 5'(lookup_count));

  // The key FIFOs keep a margin of two entries at the rates of the parsers
  a_key_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
    (key_count[0] <= 4'd6) && (key_count[1] <= 4'd6));

  // Flow lookup holds until ready. The ACL lookup leaves as the key enters
  // stage 2, so a key waits there while it is out.
  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cls_flow_lookup_valid && !flow_cls_lookup_ready |=>
      cls_flow_lookup_valid && $stable(
    cls_flow_lookup_key
  ));

  a_lookup_from_stage :
  assert property (@(posedge clk) disable iff (!rst_n) cls_flow_lookup_valid |-> s2_valid);

  if (ACL_EN) begin : g_acl_lookup
    a_acl_with_flow :
    assert property (@(posedge clk) disable iff (!rst_n) cls_acl_lookup_valid |-> s2_valid);
  end else begin : g_no_acl_lookup
    a_acl_silent :
    assert property (@(posedge clk) disable iff (!rst_n) !cls_acl_lookup_valid);
  end

  // One verdict per cycle
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cls_port0_verdict_valid && cls_port1_verdict_valid));

  // Every register read answered once, three cycles later
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) register_read |-> ##3 reg_mmio_rsp_valid);

  a_response_read :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 reg_mmio_rsp_valid |-> $past(
    register_read, 3
  ));

  // Acknowledges only while or just after their request
  a_reset_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (cls_cfg_reset_ack & ~$past(
    cfg_func_ctrl.reset_req
  )) == '0);

  a_quiesce_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (cls_cfg_quiesce_ack & ~$past(
    cfg_func_ctrl.quiesce_req
  )) == '0);

endmodule

bind hep_classify hep_classify_checker #(
  .ACL_EN(ACL_EN)
) u_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .cfg_func_ctrl          (cfg_func_ctrl),
  .cls_cfg_quiesce_ack    (cls_cfg_quiesce_ack),
  .cls_cfg_reset_ack      (cls_cfg_reset_ack),
  .parser0_cls_key_valid  (parser0_cls_key_valid),
  .parser1_cls_key_valid  (parser1_cls_key_valid),
  .key_push_ready         (key_push_ready),
  .key_count              (key_count),
  .context_count          (context_count),
  .flow_count             (flow_count),
  .acl_count              (acl_count),
  .cls_port0_verdict_valid(cls_port0_verdict_valid),
  .cls_port1_verdict_valid(cls_port1_verdict_valid),
  .cls_flow_lookup_valid  (cls_flow_lookup_valid),
  .cls_flow_lookup_key    (cls_flow_lookup_key),
  .flow_cls_lookup_ready  (flow_cls_lookup_ready),
  .flow_cls_rsp_valid     (flow_cls_rsp_valid),
  .flow_push_ready        (flow_push_ready),
  .cls_acl_lookup_valid   (cls_acl_lookup_valid),
  .s2_valid               (s2_valid),
  .lookup_count           (lookup_count),
  .acl_cls_rsp_valid      (acl_cls_rsp_valid),
  .acl_push_ready         (acl_push_ready),
  .mmio_reg_req_valid     (mmio_reg_req_valid),
  .mmio_reg_req_write     (mmio_reg_req.write),
  .reg_mmio_rsp_valid     (reg_mmio_rsp_valid)
);

`endif
