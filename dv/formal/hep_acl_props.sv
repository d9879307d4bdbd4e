// =============================================================================
// hep_acl_props.sv : ACL lookup against one instant of the rule table
// =============================================================================

module hep_acl_props
  import hep_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  cls_acl_lookup_valid,
  input flow_key_t             cls_acl_lookup_key,
  input logic                  acl_cls_rsp_valid,
  input acl_rsp_t              acl_cls_rsp,
  input logic                  watch_valid,
  input flow_key_t             watch_value,
  input flow_key_t             watch_mask,
  input action_t               watch_action,
  input logic [ACL_RULE_W-1:0] watch_rule_i
);

  // ===========================================================================
  // Watched rule as the lookup sees it
  // ===========================================================================
  // The rule table is sampled one cycle after the lookup, when the key is in
  // its first stage. Whatever commits follow, the response must be the one
  // that table gives, so the watched rule's match and action are taken there
  // and carried to the response.

  localparam int DELAY = 5;

  typedef struct packed {
    logic    valid;
    logic    match;
    action_t action;
  } watch_stage_t;

  logic         lookup_q;
  flow_key_t    key_q;
  watch_stage_t stage_q[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
      for (int d = 0; d < DELAY; d++) stage_q[d] <= '0;
    end else begin
      lookup_q        <= cls_acl_lookup_valid;
      stage_q[0].valid  <= lookup_q;
      stage_q[0].match  <= watch_valid && (((key_q ^ watch_value) & watch_mask) == '0);
      stage_q[0].action <= watch_action;
      for (int d = 1; d < DELAY; d++) stage_q[d] <= stage_q[d-1];
    end
  end

  always_ff @(posedge clk) begin
    if (cls_acl_lookup_valid) begin
      key_q <= cls_acl_lookup_key;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  p_response_latency :
  assert property (@(posedge clk) !rst_n || acl_cls_rsp_valid == stage_q[DELAY-1].valid);

  // A matching rule is reported, or one of higher priority
  p_match_reported :
  assert property (@(posedge clk) !rst_n || !(stage_q[DELAY-1].valid && stage_q[DELAY-1].match)
    || (acl_cls_rsp.hit && acl_cls_rsp.rule <= watch_rule_i));

  // A reported rule matched, and its action is the one of the same instant
  p_hit_consistent :
  assert property (@(posedge clk) !rst_n
    || !(stage_q[DELAY-1].valid && acl_cls_rsp.hit && acl_cls_rsp.rule == watch_rule_i)
    || (stage_q[DELAY-1].match && acl_cls_rsp.action == stage_q[DELAY-1].action));

endmodule
