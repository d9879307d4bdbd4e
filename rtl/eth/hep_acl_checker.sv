// =============================================================================
// hep_acl_checker.sv : ACL lookup latency and register response
// =============================================================================

module hep_acl_checker
  import hep_pkg::*;
(
  input logic     clk,
  input logic     rst_n,
  input logic     cls_acl_lookup_valid,
  input logic     acl_cls_rsp_valid,
  input logic     mmio_reg_req_valid,
  input reg_req_t mmio_reg_req,
  input logic     reg_mmio_rsp_valid
);

  localparam int LOOKUP_LATENCY = 6;

  // Every lookup answers a fixed number of cycles later, so order is kept
  assert_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_acl_lookup_valid |-> ##LOOKUP_LATENCY acl_cls_rsp_valid);

  assert_no_spurious_response :
  assert property (@(posedge clk) disable iff (!rst_n) acl_cls_rsp_valid |-> $past(
    cls_acl_lookup_valid, LOOKUP_LATENCY
  ));

  assert_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmio_reg_req_valid && !mmio_reg_req.write |=> reg_mmio_rsp_valid);

endmodule

bind hep_acl hep_acl_checker u_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .cls_acl_lookup_valid(cls_acl_lookup_valid),
  .acl_cls_rsp_valid   (acl_cls_rsp_valid),
  .mmio_reg_req_valid  (mmio_reg_req_valid),
  .mmio_reg_req        (mmio_reg_req),
  .reg_mmio_rsp_valid  (reg_mmio_rsp_valid)
);
