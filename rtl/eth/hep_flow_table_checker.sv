// =============================================================================
// hep_flow_table_checker.sv : assertions bound to hep_flow_table
// =============================================================================

`ifndef SYNTHESIS

module hep_flow_table_checker
  import hep_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input func_ctrl_t                cfg_func_ctrl,
  input logic       [NUM_FUNC-1:0] flow_cfg_quiesce_ack,
  input logic       [NUM_FUNC-1:0] flow_cfg_reset_ack,
  input logic                      cls_flow_lookup_valid,
  input logic                      flow_cls_lookup_ready,
  input logic                      flow_cls_rsp_valid,
  input logic                      mmio_reg_req_valid,
  input logic                      mmio_reg_req_write,
  input logic                      reg_mmio_rsp_valid,
  input logic                      engine_busy,
  input logic                      engine_store_req,
  input logic                      store_engine_grant
);

  localparam int LOOKUP_LATENCY = 6;

  logic lookup_accept;
  logic register_read;
  logic engine_waiting;

  assign lookup_accept  = cls_flow_lookup_valid && flow_cls_lookup_ready;
  assign register_read  = mmio_reg_req_valid && !mmio_reg_req_write;
  assign engine_waiting = engine_busy && engine_store_req && !store_engine_grant;

  // Control known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {
      flow_cls_lookup_ready,
      flow_cls_rsp_valid,
      reg_mmio_rsp_valid,
      flow_cfg_reset_ack,
      flow_cfg_quiesce_ack
    }
  ));

  // One response per lookup, in order, at a fixed latency
  a_lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_accept |-> ##LOOKUP_LATENCY flow_cls_rsp_valid);

  a_response_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##LOOKUP_LATENCY flow_cls_rsp_valid |-> $past(
    lookup_accept, LOOKUP_LATENCY
  ));

  // Ready falls in one cycle of four at most
  a_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !flow_cls_lookup_ready |=> flow_cls_lookup_ready [* 3]);

  a_ready_needs_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !flow_cls_lookup_ready |-> engine_busy);

  // A busy engine reaches the RAMs within seven cycles
  a_engine_slot :
  assert property (@(posedge clk) disable iff (!rst_n) engine_waiting [* 7] |=> !engine_waiting);

  a_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n) store_engine_grant |-> engine_store_req);

  // Every register read answered once, two cycles later
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) register_read |-> ##2 reg_mmio_rsp_valid);

  a_response_read :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 reg_mmio_rsp_valid |-> $past(
    register_read, 2
  ));

  // Acknowledges only while or just after their request
  a_reset_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (flow_cfg_reset_ack & ~$past(
    cfg_func_ctrl.reset_req
  )) == '0);

  a_quiesce_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (flow_cfg_quiesce_ack & ~$past(
    cfg_func_ctrl.quiesce_req
  )) == '0);

endmodule

bind hep_flow_table hep_flow_table_checker u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg_func_ctrl        (cfg_func_ctrl),
  .flow_cfg_quiesce_ack (flow_cfg_quiesce_ack),
  .flow_cfg_reset_ack   (flow_cfg_reset_ack),
  .cls_flow_lookup_valid(cls_flow_lookup_valid),
  .flow_cls_lookup_ready(flow_cls_lookup_ready),
  .flow_cls_rsp_valid   (flow_cls_rsp_valid),
  .mmio_reg_req_valid   (mmio_reg_req_valid),
  .mmio_reg_req_write   (mmio_reg_req.write),
  .reg_mmio_rsp_valid   (reg_mmio_rsp_valid),
  .engine_busy          (engine_busy),
  .engine_store_req     (engine_store_req),
  .store_engine_grant   (store_engine_grant)
);

`endif
