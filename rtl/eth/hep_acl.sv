// =============================================================================
// hep_acl.sv : ternary ACL with pipelined priority encode
// =============================================================================

module hep_acl
  import hep_pkg::*;
#(
  // A power of two from 4 up. Smaller sizes are for proofs and layout trials.
  parameter int NUM_RULES = ACL_RULES
) (
  input  logic       clk,
  input  logic       rst_n,
  input  func_ctrl_t cfg_func_ctrl,
  input  logic       cls_acl_lookup_valid,
  input  flow_key_t  cls_acl_lookup_key,
  output logic       acl_cls_rsp_valid,
  output acl_rsp_t   acl_cls_rsp,
  input  reg_req_t   mmio_reg_req,
  input  logic       mmio_reg_req_valid,
  output logic       reg_mmio_rsp_valid,
  output reg_rsp_t   reg_mmio_rsp
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int KEY_QWORDS = 5;
  localparam int CHUNKS = 8;
  localparam int CHUNK_W = (FLOW_KEY_W + CHUNKS - 1) / CHUNKS;
  localparam int KEY_PAD_W = CHUNK_W * CHUNKS;
  localparam int RULE_W = $clog2(NUM_RULES);
  // Below 32 rules there are still two groups, so that a small proof covers
  // both encode stages
  localparam int GROUP_SIZE = (NUM_RULES >= 32) ? 16 : NUM_RULES / 2;
  localparam int GROUPS = NUM_RULES / GROUP_SIZE;
  localparam int GROUP_W = $clog2(GROUP_SIZE);

  localparam logic [7:0] REG_VALUE0 = 8'h00;
  localparam logic [7:0] REG_MASK0 = 8'h28;
  localparam logic [7:0] REG_ACTION = 8'h50;
  localparam logic [7:0] REG_COMMIT = 8'h58;
  localparam int COMMIT_VALID_BIT = 16;

  typedef logic [KEY_QWORDS-1:0][63:0] key_qwords_t;

  if (NUM_RULES < 4 || NUM_RULES > ACL_RULES || (NUM_RULES & (NUM_RULES - 1)) != 0) begin : g_size
    $error("hep_acl: NUM_RULES must be a power of two from 4 to ACL_RULES");
  end

  // ===========================================================================
  // Key layout helpers
  // ===========================================================================

  function automatic flow_key_t qwords_to_key(key_qwords_t words);
    flow_key_t key;
    key.func     = words[0][6:0];
    key.ip_v6    = words[0][8];
    key.protocol = words[0][23:16];
    key.src_port = words[0][47:32];
    key.dst_port = words[0][63:48];
    key.src_addr = {words[1], words[2]};
    key.dst_addr = {words[3], words[4]};
    return key;
  endfunction

  function automatic logic [63:0] merge_bytes(logic [63:0] old_value, logic [63:0] new_value,
                                              logic [7:0] byte_enable);
    logic [63:0] merged;
    for (int b = 0; b < 8; b++) begin
      merged[b*8+:8] = byte_enable[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  // ===========================================================================
  // Staging registers and commit
  // ===========================================================================

  key_qwords_t                  stage_value_q;
  key_qwords_t                  stage_mask_q;
  logic        [          63:0] stage_action_q;

  logic        [ NUM_RULES-1:0] rule_valid_q;
  // Packed, because every rule is compared in every lookup: these are
  // registers, not a memory
  flow_key_t   [ NUM_RULES-1:0] rule_value_q;
  flow_key_t   [ NUM_RULES-1:0] rule_mask_q;
  action_t     [ NUM_RULES-1:0] rule_action_q;

  logic                         reg_write;
  logic                         reg_read;
  logic        [           7:0] reg_offset;
  logic                         commit;
  logic        [ACL_RULE_W-1:0] commit_index;
  logic        [    RULE_W-1:0] commit_rule;
  logic                         pf_reset;

  assign reg_write = mmio_reg_req_valid && mmio_reg_req.write && !mmio_reg_req.vf_bar;
  assign reg_read = mmio_reg_req_valid && !mmio_reg_req.write;
  assign reg_offset = mmio_reg_req.offset[7:0];
  assign pf_reset = cfg_func_ctrl.reset_req[PF_FUNC];

  // A commit to a rule past NUM_RULES is ignored
  assign commit_index = mmio_reg_req.wdata[ACL_RULE_W-1:0];
  assign commit_rule = commit_index[RULE_W-1:0];
  assign commit = reg_write && (reg_offset == REG_COMMIT) && mmio_reg_req.byte_enable[0] &&
                  (int'(commit_index) < NUM_RULES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_value_q  <= '0;
      stage_mask_q   <= '0;
      stage_action_q <= '0;
    end else if (pf_reset) begin
      stage_value_q  <= '0;
      stage_mask_q   <= '0;
      stage_action_q <= '0;
    end else if (reg_write) begin
      for (int w = 0; w < KEY_QWORDS; w++) begin
        if (reg_offset == REG_VALUE0 + 8'(w * 8)) begin
          stage_value_q[w] <=
            merge_bytes(stage_value_q[w], mmio_reg_req.wdata, mmio_reg_req.byte_enable);
        end
        if (reg_offset == REG_MASK0 + 8'(w * 8)) begin
          stage_mask_q[w] <=
            merge_bytes(stage_mask_q[w], mmio_reg_req.wdata, mmio_reg_req.byte_enable);
        end
      end
      if (reg_offset == REG_ACTION) begin
        stage_action_q <= merge_bytes(stage_action_q, mmio_reg_req.wdata, mmio_reg_req.byte_enable);
      end
    end
  end

  // Rule storage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_valid_q <= '0;
    end else if (pf_reset) begin
      rule_valid_q <= '0;
    end else if (commit) begin
      rule_valid_q[commit_rule] <= mmio_reg_req.wdata[COMMIT_VALID_BIT];
    end
  end

  // Value, mask and action are datapath, qualified by rule_valid_q
  always_ff @(posedge clk) begin
    if (commit) begin
      rule_value_q[commit_rule]        <= qwords_to_key(stage_value_q);
      rule_mask_q[commit_rule]         <= qwords_to_key(stage_mask_q);
      rule_action_q[commit_rule].kind  <= action_kind_e'(stage_action_q[1:0]);
      rule_action_q[commit_rule].queue <= stage_action_q[10:8];
    end
  end

  // ===========================================================================
  // Register read
  // ===========================================================================

  // The staging qwords are read by index from a map of 16 qword slots
  localparam int READ_SLOTS = 16;
  localparam int READ_SLOT_W = $clog2(READ_SLOTS);
  localparam int VALUE_SLOT = int'(REG_VALUE0) / 8;
  localparam int MASK_SLOT = int'(REG_MASK0) / 8;
  localparam int ACTION_SLOT = int'(REG_ACTION) / 8;

  logic [READ_SLOTS-1:0][63:0] read_slots;
  logic [          63:0]       read_data;
  logic                        read_slot_hit;

  always_comb begin
    read_slots = '0;
    for (int w = 0; w < KEY_QWORDS; w++) begin
      read_slots[VALUE_SLOT+w] = stage_value_q[w];
      read_slots[MASK_SLOT+w]  = stage_mask_q[w];
    end
    read_slots[ACTION_SLOT] = stage_action_q;
  end

  assign read_slot_hit = reg_offset[7:READ_SLOT_W+3] == '0 && reg_offset[2:0] == 3'b000
                      && !mmio_reg_req.vf_bar;
  assign read_data = read_slot_hit ? read_slots[reg_offset[READ_SLOT_W+2:3]] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      reg_mmio_rsp_valid <= reg_read;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_read) begin
      reg_mmio_rsp.rdata <= read_data;
    end
  end

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================
  // s1 key registered, s2 chunk compares, s3 rule match, s4 group encode,
  // s5 final encode, s6 action select.

  logic                                   valid_s1;
  flow_key_t                              key_s1;
  logic      [NUM_RULES-1:0][ CHUNKS-1:0] chunk_match_s2;
  logic                                   valid_s2;
  logic      [NUM_RULES-1:0]              rule_match_s3;
  logic                                   valid_s3;
  logic      [   GROUPS-1:0]              group_hit_s4;
  logic      [   GROUPS-1:0][GROUP_W-1:0] group_index_s4;
  logic                                   valid_s4;
  logic                                   hit_s5;
  logic      [   RULE_W-1:0]              rule_s5;
  logic                                   valid_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1          <= 1'b0;
      valid_s2          <= 1'b0;
      valid_s3          <= 1'b0;
      valid_s4          <= 1'b0;
      valid_s5          <= 1'b0;
      acl_cls_rsp_valid <= 1'b0;
    end else begin
      valid_s1          <= cls_acl_lookup_valid;
      valid_s2          <= valid_s1;
      valid_s3          <= valid_s2;
      valid_s4          <= valid_s3;
      valid_s5          <= valid_s4;
      acl_cls_rsp_valid <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (cls_acl_lookup_valid) begin
      key_s1 <= cls_acl_lookup_key;
    end
  end

  // Chunk compares
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int r = 0; r < NUM_RULES; r++) begin
        logic [KEY_PAD_W-1:0] difference;
        difference = KEY_PAD_W'((key_s1 ^ rule_value_q[r]) & rule_mask_q[r]);
        for (int c = 0; c < CHUNKS; c++) begin
          chunk_match_s2[r][c] <= ~|difference[c*CHUNK_W+:CHUNK_W];
        end
      end
    end
  end

  // Rule match. A commit between s1 and s3 is seen whole or not at all,
  // because the valid bit is sampled here with the compares of s2.
  logic [NUM_RULES-1:0] rule_valid_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      rule_valid_s2 <= rule_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int r = 0; r < NUM_RULES; r++) begin
        rule_match_s3[r] <= rule_valid_s2[r] && (&chunk_match_s2[r]);
      end
    end
  end

  // Group encode
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_hit_s4[g]   <= |rule_match_s3[g*GROUP_SIZE+:GROUP_SIZE];
        group_index_s4[g] <= '0;
        for (int i = GROUP_SIZE - 1; i >= 0; i--) begin
          if (rule_match_s3[g*GROUP_SIZE+i]) begin
            group_index_s4[g] <= GROUP_W'(i);
          end
        end
      end
    end
  end

  // Final encode
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      hit_s5  <= |group_hit_s4;
      rule_s5 <= '0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (group_hit_s4[g]) begin
          rule_s5 <= RULE_W'(g * GROUP_SIZE) | RULE_W'(group_index_s4[g]);
        end
      end
    end
  end

  // ===========================================================================
  // Action select
  // ===========================================================================
  // The rule was matched four cycles before its action is read. A commit to the
  // same rule in between would mix old match and new action, so the actions
  // replaced in the last four cycles are kept and the oldest one is used.

  localparam int HISTORY = 4;

  logic    [HISTORY-1:0]             history_valid_q;
  logic    [HISTORY-1:0][RULE_W-1:0] history_rule_q;
  action_t [HISTORY-1:0]             history_action_q;
  action_t                           action_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[HISTORY-2:0], commit};
    end
  end

  always_ff @(posedge clk) begin
    history_rule_q   <= {history_rule_q[HISTORY-2:0], commit_rule};
    history_action_q <= {history_action_q[HISTORY-2:0], rule_action_q[commit_rule]};
  end

  // The oldest replaced action of the rule is picked by a one-hot select
  logic    [HISTORY-1:0] history_match;
  logic    [HISTORY-1:0] history_pick;
  logic                  history_any;
  logic                  history_older;
  action_t               history_action;

  always_comb begin
    for (int h = 0; h < HISTORY; h++) begin
      history_match[h] = history_valid_q[h] && history_rule_q[h] == rule_s5;
    end
    history_older = 1'b0;
    for (int h = HISTORY - 1; h >= 0; h--) begin
      history_pick[h] = history_match[h] && !history_older;
      history_older   = history_older || history_match[h];
    end
    history_any    = |history_match;
    history_action = '0;
    for (int h = 0; h < HISTORY; h++) begin
      history_action = history_action | (history_action_q[h] & {ACTION_W{history_pick[h]}});
    end
  end

  assign action_s5 = history_any ? history_action : rule_action_q[rule_s5];

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      acl_cls_rsp.hit    <= hit_s5;
      acl_cls_rsp.rule   <= ACL_RULE_W'(rule_s5);
      acl_cls_rsp.action <= action_s5;
    end
  end

endmodule
