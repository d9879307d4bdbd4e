// =============================================================================
// tb_hep_acl.sv : ACL lookups against a rule model
// =============================================================================

module tb_hep_acl
  import hep_pkg::*;
#(
  parameter int NUM_RULES = ACL_RULES
);

  // ===========================================================================
  // Clock, reset, design
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LATENCY = 6;

  logic       clk = 1'b0;
  logic       rst_n;
  func_ctrl_t cfg_func_ctrl;
  logic       lookup_valid;
  flow_key_t  lookup_key;
  logic       rsp_valid;
  acl_rsp_t   rsp;
  reg_req_t   reg_req;
  logic       reg_req_valid;
  logic       reg_rsp_valid;
  reg_rsp_t   reg_rsp;

  always #2 clk = ~clk;

  // Register writes are driven one time unit after an edge and lookups two,
  // so that within a cycle the model sees a commit before a lookup, as the
  // design does: a lookup presented in the cycle of a commit sees the new rule.

  hep_acl #(
    .NUM_RULES(NUM_RULES)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_func_ctrl       (cfg_func_ctrl),
    .cls_acl_lookup_valid(lookup_valid),
    .cls_acl_lookup_key  (lookup_key),
    .acl_cls_rsp_valid   (rsp_valid),
    .acl_cls_rsp         (rsp),
    .mmio_reg_req        (reg_req),
    .mmio_reg_req_valid  (reg_req_valid),
    .reg_mmio_rsp_valid  (reg_rsp_valid),
    .reg_mmio_rsp        (reg_rsp)
  );

  // ===========================================================================
  // Rule model
  // ===========================================================================

  class acl_model;
    bit        valid [ACL_RULES];
    flow_key_t value [ACL_RULES];
    flow_key_t mask  [ACL_RULES];
    action_t   action[ACL_RULES];

    function acl_rsp_t lookup(flow_key_t key);
      acl_rsp_t result;
      result = '0;
      for (int r = 0; r < NUM_RULES; r++) begin
        if (valid[r] && ((key ^ value[r]) & mask[r]) == '0) begin
          result.hit    = 1'b1;
          result.rule   = ACL_RULE_W'(r);
          result.action = action[r];
          return result;
        end
      end
      return result;
    endfunction
  endclass

  acl_model model;
  acl_rsp_t expected_queue[$];
  int       checks;
  int       errors;
  int       hits;
  int       rules_used;
  int       lookups;
  int       commit_every;
  action_t  staged_action;

  // Keys are drawn from a small set of values per field so that rules hit
  function automatic flow_key_t random_key();
    flow_key_t key;
    key.func     = FUNC_W'($urandom_range(0, 3));
    key.ip_v6    = 1'($urandom_range(0, 1));
    key.protocol = $urandom_range(0, 1) ? 8'd6 : 8'd17;
    key.src_port = 16'($urandom_range(0, 3));
    key.dst_port = 16'($urandom_range(0, 3));
    key.src_addr = 128'($urandom_range(0, 3));
    key.dst_addr = {64'($urandom_range(0, 1)), 64'($urandom_range(0, 3))};
    return key;
  endfunction

  function automatic flow_key_t random_mask();
    flow_key_t mask;
    mask.func     = $urandom_range(0, 1) ? '1 : '0;
    mask.ip_v6    = 1'($urandom_range(0, 1));
    mask.protocol = $urandom_range(0, 1) ? '1 : '0;
    mask.src_port = $urandom_range(0, 1) ? '1 : '0;
    mask.dst_port = $urandom_range(0, 2) == 0 ? '1 : '0;
    mask.src_addr = $urandom_range(0, 2) == 0 ? '1 : '0;
    mask.dst_addr = $urandom_range(0, 3) == 0 ? '1 : '0;
    return mask;
  endfunction

  function automatic logic [4:0][63:0] key_to_qwords(flow_key_t key);
    logic [4:0][63:0] words;
    words           = '0;
    words[0][6:0]   = key.func;
    words[0][8]     = key.ip_v6;
    words[0][23:16] = key.protocol;
    words[0][47:32] = key.src_port;
    words[0][63:48] = key.dst_port;
    words[1]        = key.src_addr[127:64];
    words[2]        = key.src_addr[63:0];
    words[3]        = key.dst_addr[127:64];
    words[4]        = key.dst_addr[63:0];
    return words;
  endfunction

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_write(logic [19:0] offset, logic [63:0] data, logic [7:0] byte_enable = '1);
    @(posedge clk);
    #1;
    reg_req.write       = 1'b1;
    reg_req.func        = '0;
    reg_req.vf_bar      = 1'b0;
    reg_req.offset      = PF_ACL_BASE + offset;
    reg_req.byte_enable = byte_enable;
    reg_req.wdata       = data;
    reg_req_valid       = 1'b1;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
  endtask

  task automatic reg_read(logic [19:0] offset, output logic [63:0] data);
    int wait_cycles;
    @(posedge clk);
    #1;
    reg_req.write  = 1'b0;
    reg_req.vf_bar = 1'b0;
    reg_req.offset = PF_ACL_BASE + offset;
    reg_req_valid  = 1'b1;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    wait_cycles   = 0;
    while (!reg_rsp_valid) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > REG_READ_MAX_CYCLES) begin
        $error("register read not answered");
        errors++;
        break;
      end
    end
    data = reg_rsp.rdata;
  endtask

  // Commit one rule through the staging registers, in halves to test byte
  // enables. The design ignores a commit past NUM_RULES.
  task automatic commit_rule(int index, bit valid, flow_key_t value, flow_key_t mask,
                             action_t action);
    logic [4:0][63:0] value_words;
    logic [4:0][63:0] mask_words;
    value_words = key_to_qwords(value);
    mask_words  = key_to_qwords(mask);
    for (int w = 0; w < 5; w++) begin
      reg_write(20'(w * 8), value_words[w], 8'h0F);
      reg_write(20'(w * 8), value_words[w], 8'hF0);
      reg_write(20'(8'h28 + w * 8), mask_words[w]);
    end
    reg_write(20'h50, {53'b0, action.queue, 6'b0, action.kind});
    staged_action = action;
    fork
      reg_write(20'h58, {47'b0, valid, 8'b0, 8'(index)});
      begin
        @(posedge clk);
        #1;
        if (index < NUM_RULES) begin
          model.valid[index]  = valid;
          model.value[index]  = value & mask;
          model.mask[index]   = mask;
          model.action[index] = action;
        end
      end
    join
  endtask

  // ===========================================================================
  // Response checker
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      acl_rsp_t expected;
      if (expected_queue.size() == 0) begin
        $error("response with no lookup outstanding");
        errors++;
      end else begin
        expected = expected_queue.pop_front();
        checks++;
        if (rsp.hit !== expected.hit || (expected.hit && (rsp.rule !== expected.rule
            || rsp.action !== expected.action))) begin
          $error(
            "lookup %0d: expected hit %0b rule %0d action %0h, seen hit %0b rule %0d action %0h",
            checks, expected.hit, expected.rule, expected.action, rsp.hit, rsp.rule, rsp.action);
          errors++;
        end
        if (expected.hit) hits++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    int          cycle;
    logic [63:0] data;
    model        = new();
    checks       = 0;
    errors       = 0;
    hits         = 0;
    rules_used   = 32;
    lookups      = 3000;
    commit_every = 0;
    void'($value$plusargs("RULES=%d", rules_used));
    void'($value$plusargs("LOOKUPS=%d", lookups));
    void'($value$plusargs("COMMIT_EVERY=%d", commit_every));

    cfg_func_ctrl = '0;
    reg_req       = '0;
    reg_req_valid = 1'b0;
    lookup_valid  = 1'b0;
    lookup_key    = '0;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);

    // Rules and readback of the staging registers
    for (int r = 0; r < rules_used; r++) begin
      action_t   action;
      flow_key_t mask;
      action.kind  = action_kind_e'($urandom_range(0, 2));
      action.queue = LOCAL_QUEUE_W'($urandom_range(0, 7));
      mask         = random_mask();
      commit_rule(r, $urandom_range(0, 9) != 0, random_key() & mask, mask, action);
    end
    reg_read(20'h50, data);
    if (data[1:0] !== staged_action.kind) begin
      $error("ACL_ACTION readback %0h", data);
      errors++;
    end
    checks++;

    // Lookups, one per cycle with random gaps. With COMMIT_EVERY set, rules
    // are recommitted in a second thread while lookups are in flight.
    fork
      begin
        for (int n = 0; n < lookups; n++) begin
          flow_key_t key;
          @(posedge clk);
          #2;
          key          = random_key();
          lookup_valid = 1'b1;
          lookup_key   = key;
          expected_queue.push_back(model.lookup(key));
          if ($urandom_range(0, 3) == 0) begin
            @(posedge clk);
            #2;
            lookup_valid = 1'b0;
          end
        end
        @(posedge clk);
        #2;
        lookup_valid = 1'b0;
      end
      if (commit_every != 0) begin
        for (int c = 0; c < lookups / (20 * commit_every); c++) begin
          action_t   action;
          flow_key_t mask;
          int        index;
          repeat (commit_every) @(posedge clk);
          index        = $urandom_range(0, rules_used - 1);
          action.kind  = action_kind_e'($urandom_range(0, 2));
          action.queue = LOCAL_QUEUE_W'($urandom_range(0, 7));
          mask         = random_mask();
          commit_rule(index, 1'b1, random_key() & mask, mask, action);
        end
      end
    join
    repeat (LATENCY + 4) @(posedge clk);

    if (expected_queue.size() != 0) begin
      $error("%0d lookups without a response", expected_queue.size());
      errors++;
    end
    $display("acl: %0d rules, %0d checks, %0d hits, %0d errors", NUM_RULES, checks, hits, errors);
    if (errors == 0 && checks > lookups && hits > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule
