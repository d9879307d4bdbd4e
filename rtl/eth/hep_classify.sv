// =============================================================================
// hep_classify.sv : instance map and verdict merge
// =============================================================================

module hep_classify
  import hep_pkg::*;
#(
  parameter bit ACL_EN    = 1,
  parameter int MAP_VLANS = 4096
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  func_ctrl_t                cfg_func_ctrl,
  output logic       [NUM_FUNC-1:0] cls_cfg_quiesce_ack,
  output logic       [NUM_FUNC-1:0] cls_cfg_reset_ack,
  input  logic                      parser0_cls_key_valid,
  input  key_rec_t                  parser0_cls_key,
  output logic                      cls_port0_verdict_valid,
  output verdict_t                  cls_port0_verdict,
  input  logic                      parser1_cls_key_valid,
  input  key_rec_t                  parser1_cls_key,
  output logic                      cls_port1_verdict_valid,
  output verdict_t                  cls_port1_verdict,
  output logic                      cls_flow_lookup_valid,
  output flow_key_t                 cls_flow_lookup_key,
  input  logic                      flow_cls_lookup_ready,
  input  logic                      flow_cls_rsp_valid,
  input  flow_rsp_t                 flow_cls_rsp,
  output logic                      cls_acl_lookup_valid,
  output flow_key_t                 cls_acl_lookup_key,
  input  logic                      acl_cls_rsp_valid,
  input  acl_rsp_t                  acl_cls_rsp,
  input  reg_req_t                  mmio_reg_req,
  input  logic                      mmio_reg_req_valid,
  output logic                      reg_mmio_rsp_valid,
  output reg_rsp_t                  reg_mmio_rsp
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Each port delivers at most one key per cycle in bursts of up to eight,
  // and the pipeline takes at least three keys in four cycles, so eight
  // entries per port never fill. Lookups in flight are bounded by the
  // context FIFO, which sizes the response FIFOs. The ACL FIFO has two more
  // entries for the keys in stage 2, whose ACL lookups leave before their
  // contexts are pushed.
  localparam int KEY_FIFO_DEPTH = 8;
  localparam int INFLIGHT = 16;
  localparam int INFLIGHT_W = $clog2(INFLIGHT + 1);
  localparam int KEY_COUNT_W = $clog2(KEY_FIFO_DEPTH + 1);

  typedef struct packed {
    logic              port;
    parse_status_e     status;
    logic              mapped;
    logic [FUNC_W-1:0] func;
  } context_t;

  typedef struct packed {
    logic    hit;
    action_t action;
  } match_t;

  // Frame order per port is the FIFO order, so the sequence number is not kept
  typedef struct packed {
    logic          port;
    parse_status_e status;
    logic [11:0]   vlan;
    flow_key_t     key;
  } key_entry_t;

  // ===========================================================================
  // Key FIFOs and arbitration
  // ===========================================================================

  logic       [NUM_PORTS-1:0]                  key_push;
  key_entry_t [NUM_PORTS-1:0]                  key_push_data;
  logic       [NUM_PORTS-1:0]                  key_push_ready;
  logic       [NUM_PORTS-1:0]                  key_head_valid;
  key_entry_t [NUM_PORTS-1:0]                  key_head;
  logic       [NUM_PORTS-1:0]                  key_pop;
  logic       [NUM_PORTS-1:0][KEY_COUNT_W-1:0] key_count;

  assign key_push = {parser1_cls_key_valid, parser0_cls_key_valid};
  always_comb begin
    key_push_data[0] = '{
      port: 1'b0,
      status: parser0_cls_key.status,
      vlan: parser0_cls_key.vlan,
      key: parser0_cls_key.key
    };
    key_push_data[1] = '{
      port: 1'b1,
      status: parser1_cls_key.status,
      vlan: parser1_cls_key.vlan,
      key: parser1_cls_key.key
    };
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    hep_fifo #(
      .WIDTH($bits(key_entry_t)),
      .DEPTH(KEY_FIFO_DEPTH)
    ) u_key_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(key_push[p]),
      .push_ready_o(key_push_ready[p]),
      .push_data_i (key_push_data[p]),
      .pop_valid_o (key_head_valid[p]),
      .pop_ready_i (key_pop[p]),
      .pop_data_o  (key_head[p]),
      .count_o     (key_count[p])
    );
  end

  logic       last_port_q;
  logic       pick_port;
  logic       pick_valid;
  key_entry_t pick_key;
  logic       map_lookup_ready;
  logic       s1_accept;
  logic       s0_fire;

  // Round robin when both ports wait
  assign pick_port  = (key_head_valid == 2'b11) ? !last_port_q : key_head_valid[1];
  assign pick_valid = |key_head_valid;
  assign pick_key   = key_head[pick_port];
  assign s0_fire    = pick_valid && s1_accept && map_lookup_ready;
  assign key_pop    = s0_fire ? (NUM_PORTS'(1) << pick_port) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port_q <= 1'b0;
    end else if (s0_fire) begin
      last_port_q <= pick_port;
    end
  end

  // ===========================================================================
  // Instance map, stage 1
  // ===========================================================================

  logic                   map_hit_s1;
  logic    [  FUNC_W-1:0] map_func_s1;
  action_t [NUM_FUNC-1:0] default_action;
  logic                   map_pf_reset_done;

  hep_classify_map #(
    .MAP_VLANS(MAP_VLANS)
  ) u_map (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_func_ctrl     (cfg_func_ctrl),
    .mmio_reg_req      (mmio_reg_req),
    .mmio_reg_req_valid(mmio_reg_req_valid),
    .reg_mmio_rsp_valid(reg_mmio_rsp_valid),
    .reg_mmio_rsp      (reg_mmio_rsp),
    .map_lookup_ready  (map_lookup_ready),
    .lookup_map_valid  (s0_fire),
    .lookup_map_port   (pick_key.port),
    .lookup_map_vlan   (pick_key.vlan),
    .map_lookup_hit_s1 (map_hit_s1),
    .map_lookup_func_s1(map_func_s1),
    .map_default_action(default_action),
    .map_pf_reset_done (map_pf_reset_done)
  );

  logic                       s1_valid;
  logic                       s1_port;
  parse_status_e              s1_status;
  flow_key_t                  s1_key;
  logic                       s1_hold_valid;
  logic                       s1_hold_hit;
  logic          [FUNC_W-1:0] s1_hold_func;
  logic                       s1_hit;
  logic          [FUNC_W-1:0] s1_func;
  logic                       s1_advance;

  // Map data lasts one cycle, so a stalled stage 1 keeps it in a hold register
  assign s1_hit    = s1_hold_valid ? s1_hold_hit : map_hit_s1;
  assign s1_func   = s1_hold_valid ? s1_hold_func : map_func_s1;
  assign s1_accept = !s1_valid || s1_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s1_hold_valid <= 1'b0;
    end else begin
      if (s1_accept) begin
        s1_valid <= s0_fire;
      end
      s1_hold_valid <= s1_valid && !s1_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_fire) begin
      s1_port   <= pick_key.port;
      s1_status <= pick_key.status;
      s1_key    <= pick_key.key;
    end
    if (s1_valid && !s1_advance && !s1_hold_valid) begin
      s1_hold_hit  <= map_hit_s1;
      s1_hold_func <= map_func_s1;
    end
  end

  // ===========================================================================
  // Lookup issue, stage 2
  // ===========================================================================
  // Stage 2 is a two-entry FIFO, so that the flow table's ready reaches no
  // further back than its head. Stage 1 advances on the FIFO's room alone.

  typedef struct packed {
    logic          port;
    parse_status_e status;
    logic          mapped;
    flow_key_t     key;
  } lookup_t;

  logic                           s2_valid;
  logic                           s2_port;
  parse_status_e                  s2_status;
  flow_key_t                      s2_key;
  logic                           s2_mapped;
  logic                           s2_advance;
  logic                           s2_push_ready;
  lookup_t                        s2_push;
  lookup_t                        s2_head;
  logic          [           1:0] lookup_count;
  logic                           context_push_ready;
  logic          [INFLIGHT_W-1:0] context_count;
  context_t                       context_push;

  // The parser leaves the function at 0; the map fills it before the lookups
  always_comb begin
    s2_push.port     = s1_port;
    s2_push.status   = s1_status;
    s2_push.mapped   = s1_hit;
    s2_push.key      = s1_key;
    s2_push.key.func = s1_hit ? s1_func : FUNC_W'(PF_FUNC);
  end

  assign s1_advance = s1_valid && s2_push_ready;

  hep_fifo #(
    .WIDTH($bits(lookup_t)),
    .DEPTH(2)
  ) u_lookup_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(s1_valid),
    .push_ready_o(s2_push_ready),
    .push_data_i (s2_push),
    .pop_valid_o (s2_valid),
    .pop_ready_i (s2_advance),
    .pop_data_o  (s2_head),
    .count_o     (lookup_count)
  );

  assign s2_port   = s2_head.port;
  assign s2_status = s2_head.status;
  assign s2_mapped = s2_head.mapped;
  assign s2_key    = s2_head.key;

  // Room in the context FIFO only grows while a lookup waits, so the lookup
  // valid, once raised, holds until ready. The FIFO's ready is a flop.
  assign cls_flow_lookup_valid = s2_valid && context_push_ready;
  assign cls_flow_lookup_key   = s2_key;
  assign s2_advance            = cls_flow_lookup_valid && flow_cls_lookup_ready;

  // The ACL lookup leaves from flops loaded as the key enters stage 2, so no
  // later than the flow lookup of the key is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_acl_lookup_valid <= 1'b0;
    end else begin
      cls_acl_lookup_valid <= s1_advance && ACL_EN;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      cls_acl_lookup_key <= s2_push.key;
    end
  end

  assign context_push.port   = s2_port;
  assign context_push.status = s2_status;
  assign context_push.mapped = s2_mapped;
  assign context_push.func   = s2_key.func;

  // ===========================================================================
  // Responses in order
  // ===========================================================================

  logic                      context_valid;
  context_t                  context_head;
  logic                      flow_valid;
  match_t                    flow_head;
  logic                      flow_push_ready;
  logic                      acl_valid;
  match_t                    acl_head;
  logic                      acl_push_ready;
  logic                      merge;
  match_t                    flow_push_data;
  logic     [INFLIGHT_W-1:0] flow_count;
  logic     [INFLIGHT_W-1:0] acl_count;

  hep_fifo #(
    .WIDTH($bits(context_t)),
    .DEPTH(INFLIGHT)
  ) u_context_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(s2_advance),
    .push_ready_o(context_push_ready),
    .push_data_i (context_push),
    .pop_valid_o (context_valid),
    .pop_ready_i (merge),
    .pop_data_o  (context_head),
    .count_o     (context_count)
  );

  assign flow_push_data.hit    = flow_cls_rsp.hit;
  assign flow_push_data.action = flow_cls_rsp.action;

  hep_fifo #(
    .WIDTH($bits(match_t)),
    .DEPTH(INFLIGHT)
  ) u_flow_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(flow_cls_rsp_valid),
    .push_ready_o(flow_push_ready),
    .push_data_i (flow_push_data),
    .pop_valid_o (flow_valid),
    .pop_ready_i (merge),
    .pop_data_o  (flow_head),
    .count_o     (flow_count)
  );

  if (ACL_EN) begin : g_acl
    match_t acl_push_data;

    assign acl_push_data.hit    = acl_cls_rsp.hit;
    assign acl_push_data.action = acl_cls_rsp.action;

    hep_fifo #(
      .WIDTH($bits(match_t)),
      .DEPTH(INFLIGHT + 2)
    ) u_acl_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(acl_cls_rsp_valid),
      .push_ready_o(acl_push_ready),
      .push_data_i (acl_push_data),
      .pop_valid_o (acl_valid),
      .pop_ready_i (merge),
      .pop_data_o  (acl_head),
      .count_o     (acl_count)
    );
  end else begin : g_no_acl
    // Without the ACL every response counts as a miss
    assign acl_push_ready = 1'b1;
    assign acl_valid      = 1'b1;
    assign acl_head       = '0;
    assign acl_count      = '0;
  end

  assign merge = context_valid && flow_valid && acl_valid;

  // ===========================================================================
  // Verdict
  // ===========================================================================

  logic                    function_live;
  action_t                 chosen;
  counter_e                chosen_drop;
  verdict_t                verdict;
  action_t                 fallback;
  logic                    can_match;

  // Function state is registered, so the verdict selects one flag. The
  // acknowledges below are delayed to match.
  logic     [NUM_FUNC-1:0] func_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_live_q <= '0;
    end else begin
      func_live_q <= cfg_func_ctrl.enable & cfg_func_ctrl.bus_master &
          ~cfg_func_ctrl.quiesce_req & ~cfg_func_ctrl.reset_req;
    end
  end

  // Flag and default action are read by index from arrays padded to every
  // function number, and the padding reads as a dead function
  localparam int FUNC_SLOTS = 2 ** FUNC_W;

  logic    [FUNC_SLOTS-1:0] func_live_padded;
  action_t [FUNC_SLOTS-1:0] default_action_padded;

  assign func_live_padded      = FUNC_SLOTS'(func_live_q);
  assign default_action_padded = (FUNC_SLOTS * $bits(action_t))'(default_action);
  assign function_live         = func_live_padded[context_head.func];
  assign fallback              = default_action_padded[context_head.func];

  assign can_match             = (context_head.status == PARSE_OK);

  always_comb begin
    if (can_match && flow_head.hit) begin
      chosen      = flow_head.action;
      chosen_drop = CNT_DROP_FLOW;
    end else if (can_match && acl_head.hit) begin
      chosen      = acl_head.action;
      chosen_drop = CNT_DROP_ACL;
    end else begin
      chosen      = fallback;
      chosen_drop = CNT_DROP_FLOW;
    end
  end

  // Kind 3 is not an action and drops the frame like a drop action
  always_comb begin
    verdict.func  = context_head.func;
    verdict.queue = '0;
    if (context_head.status == PARSE_MALFORMED) begin
      verdict.kind   = ACT_DROP;
      verdict.func   = context_head.mapped ? context_head.func : FUNC_W'(PF_FUNC);
      verdict.reason = CNT_DROP_MALFORMED;
    end else if (!context_head.mapped) begin
      verdict.kind   = ACT_DROP;
      verdict.func   = FUNC_W'(PF_FUNC);
      verdict.reason = CNT_DROP_NO_INSTANCE;
    end else if (!function_live) begin
      verdict.kind   = ACT_DROP;
      verdict.reason = CNT_DROP_VF_DISABLED;
    end else if (chosen.kind == ACT_DELIVER) begin
      verdict.kind   = ACT_DELIVER;
      verdict.queue  = chosen.queue;
      verdict.reason = CNT_RX_DELIVERED;
    end else if (chosen.kind == ACT_FORWARD) begin
      verdict.kind   = ACT_FORWARD;
      verdict.reason = CNT_RX_FORWARDED;
    end else begin
      verdict.kind   = ACT_DROP;
      verdict.reason = chosen_drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_port0_verdict_valid <= 1'b0;
      cls_port1_verdict_valid <= 1'b0;
    end else begin
      cls_port0_verdict_valid <= merge && !context_head.port;
      cls_port1_verdict_valid <= merge && context_head.port;
    end
  end

  always_ff @(posedge clk) begin
    if (merge && !context_head.port) begin
      cls_port0_verdict <= verdict;
    end
    if (merge && context_head.port) begin
      cls_port1_verdict <= verdict;
    end
  end

  // ===========================================================================
  // Quiesce and reset
  // ===========================================================================

  // Frames of a function in reset still get a verdict, so nothing waits on
  // it. The requests pass the same register as the function state.
  logic [NUM_FUNC-1:0] quiesce_req_q;
  logic [NUM_FUNC-1:0] reset_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_req_q       <= '0;
      reset_req_q         <= '0;
      cls_cfg_quiesce_ack <= '0;
      cls_cfg_reset_ack   <= '0;
    end else begin
      quiesce_req_q <= cfg_func_ctrl.quiesce_req;
      reset_req_q <= cfg_func_ctrl.reset_req;
      cls_cfg_quiesce_ack <= quiesce_req_q & cfg_func_ctrl.quiesce_req;
      cls_cfg_reset_ack   <= reset_req_q & cfg_func_ctrl.reset_req &
          {{(NUM_FUNC - 1) {1'b1}}, map_pf_reset_done};
    end
  end

endmodule
