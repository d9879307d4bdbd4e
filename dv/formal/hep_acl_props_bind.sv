// =============================================================================
// hep_acl_props_bind.sv : simulation bind of the ACL commit properties
// =============================================================================

bind hep_acl hep_acl_props u_props (
  .clk                 (clk),
  .rst_n               (rst_n),
  .cls_acl_lookup_valid(cls_acl_lookup_valid),
  .cls_acl_lookup_key  (cls_acl_lookup_key),
  .acl_cls_rsp_valid   (acl_cls_rsp_valid),
  .acl_cls_rsp         (acl_cls_rsp),
  .watch_valid         (rule_valid_q[0]),
  .watch_value         (rule_value_q[0]),
  .watch_mask          (rule_mask_q[0]),
  .watch_action        (rule_action_q[0]),
  .watch_rule_i        (hep_pkg::ACL_RULE_W'(0))
);
