// =============================================================================
// hep_acl_formal.sv : formal harness of hep_acl
// =============================================================================

module hep_acl_formal
  import hep_pkg::*;
#(
  parameter int NUM_RULES = ACL_RULES
) (
  input logic      clk,
  input logic      pf_reset,
  input logic      lookup_valid,
  input flow_key_t lookup_key,
  input logic      reg_valid,
  input reg_req_t  reg_req
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  localparam int RULE_W = $clog2(NUM_RULES);

  // Uninitialized and never written, so it holds one arbitrary rule index
  logic [RULE_W-1:0] watch_rule;

  always_ff @(posedge clk) watch_rule <= watch_rule;

  func_ctrl_t func_ctrl;
  logic       rsp_valid;
  acl_rsp_t   rsp;
  logic       reg_rsp_valid;
  reg_rsp_t   reg_rsp;

  always_comb begin
    func_ctrl                    = '0;
    func_ctrl.reset_req[PF_FUNC] = pf_reset;
  end

  hep_acl #(
    .NUM_RULES(NUM_RULES)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_func_ctrl       (func_ctrl),
    .cls_acl_lookup_valid(lookup_valid),
    .cls_acl_lookup_key  (lookup_key),
    .acl_cls_rsp_valid   (rsp_valid),
    .acl_cls_rsp         (rsp),
    .mmio_reg_req        (reg_req),
    .mmio_reg_req_valid  (reg_valid),
    .reg_mmio_rsp_valid  (reg_rsp_valid),
    .reg_mmio_rsp        (reg_rsp)
  );

  hep_acl_props u_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cls_acl_lookup_valid(lookup_valid),
    .cls_acl_lookup_key  (lookup_key),
    .acl_cls_rsp_valid   (rsp_valid),
    .acl_cls_rsp         (rsp),
    .watch_valid         (dut.rule_valid_q[watch_rule]),
    .watch_value         (dut.rule_value_q[watch_rule]),
    .watch_mask          (dut.rule_mask_q[watch_rule]),
    .watch_action        (dut.rule_action_q[watch_rule]),
    .watch_rule_i        (ACL_RULE_W'(watch_rule))
  );

endmodule
