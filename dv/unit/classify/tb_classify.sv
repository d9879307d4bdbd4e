// =============================================================================
// tb_classify.sv : classifier against a verdict model
// =============================================================================

module tb_classify #(
  parameter bit ACL_EN    = 1,
  parameter int MAP_VLANS = 4096
);

  import hep_pkg::*;

  localparam int VLANS = 8;
  localparam int MAP_ENTRIES = NUM_PORTS * VLANS;

  // Keys use eight VLAN IDs: 0 to 5, the last VLAN of the map, and one past
  // it (4094 in a full map). A VLAN past the map is never an instance.
  function automatic int slot_vlan(int slot);
    if (slot < VLANS - 2) return slot;
    if (slot == VLANS - 2) return MAP_VLANS - 1;
    return MAP_VLANS < 4096 ? MAP_VLANS : 4094;
  endfunction

  function automatic int vlan_slot(int vlan);
    for (int slot = 0; slot < VLANS; slot++) begin
      if (slot_vlan(slot) == vlan) return slot;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Reference
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [FUNC_W-1:0] func;
  } map_entry_t;

  // The responders answer from fixed functions of the key, so the verdict of
  // a key is known when its parser sends it
  function automatic flow_rsp_t flow_answer(flow_key_t key);
    flow_rsp_t rsp;
    rsp.hit          = ((key.src_port[2:0] ^ key.func[2:0]) == 3'd0);
    rsp.action.kind  = action_kind_e'(key.dst_port[1:0]);
    rsp.action.queue = key.dst_port[4:2];
    return rsp;
  endfunction

  function automatic acl_rsp_t acl_answer(flow_key_t key);
    acl_rsp_t rsp;
    rsp.hit          = (key.protocol[1:0] == key.func[1:0]);
    rsp.rule         = key.protocol;
    rsp.action.kind  = action_kind_e'(key.dst_port[6:5]);
    rsp.action.queue = key.dst_port[9:7];
    return rsp;
  endfunction

  class verdict_model;
    map_entry_t map           [MAP_ENTRIES];
    action_t    default_action[   NUM_FUNC];

    function verdict_t from_action(action_t action, logic [FUNC_W-1:0] func, counter_e drop);
      verdict_t v;
      v.func  = func;
      v.queue = '0;
      case (action.kind)
        ACT_DELIVER: begin
          v.kind   = ACT_DELIVER;
          v.queue  = action.queue;
          v.reason = CNT_RX_DELIVERED;
        end
        ACT_FORWARD: begin
          v.kind   = ACT_FORWARD;
          v.reason = CNT_RX_FORWARDED;
        end
        default: begin
          v.kind   = ACT_DROP;
          v.reason = drop;
        end
      endcase
      return v;
    endfunction

    function verdict_t expect_verdict(key_rec_t rec, func_ctrl_t ctrl);
      map_entry_t              entry;
      logic       [FUNC_W-1:0] func;
      flow_key_t               key;
      verdict_t                v;
      entry    = map[rec.port*VLANS+vlan_slot(int'(rec.vlan))];
      func     = entry.func;
      key      = rec.key;
      key.func = func;
      v        = '0;
      if (rec.status == PARSE_MALFORMED) begin
        v.kind   = ACT_DROP;
        v.func   = entry.valid ? func : '0;
        v.reason = CNT_DROP_MALFORMED;
      end else if (!entry.valid) begin
        v.kind   = ACT_DROP;
        v.func   = '0;
        v.reason = CNT_DROP_NO_INSTANCE;
      end else if (!ctrl.enable[func] || !ctrl.bus_master[func] || ctrl.quiesce_req[func] ||
                   ctrl.reset_req[func]) begin
        v.kind   = ACT_DROP;
        v.func   = func;
        v.reason = CNT_DROP_VF_DISABLED;
      end else if (rec.status != PARSE_OK) begin
        v = from_action(default_action[func], func, CNT_DROP_FLOW);
      end else if (flow_answer(key).hit) begin
        v = from_action(flow_answer(key).action, func, CNT_DROP_FLOW);
      end else if (ACL_EN && acl_answer(key).hit) begin
        v = from_action(acl_answer(key).action, func, CNT_DROP_ACL);
      end else begin
        v = from_action(default_action[func], func, CNT_DROP_FLOW);
      end
      return v;
    endfunction
  endclass

  class key_stimulus;
    rand parse_status_e       status;
    rand logic          [2:0] vlan;
    rand flow_key_t           key;

    constraint c_status {
      status dist {
        PARSE_OK            := 70,
        PARSE_BEYOND_WINDOW := 6,
        PARSE_MALFORMED     := 8,
        PARSE_FRAGMENT      := 8,
        PARSE_NON_IP        := 8
      };
    }
  endclass

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                      clk;
  logic                      rst_n;
  func_ctrl_t                cfg_func_ctrl;
  logic       [NUM_FUNC-1:0] cls_cfg_quiesce_ack;
  logic       [NUM_FUNC-1:0] cls_cfg_reset_ack;
  logic                      parser_valid          [NUM_PORTS];
  key_rec_t                  parser_key            [NUM_PORTS];
  logic                      verdict_valid         [NUM_PORTS];
  verdict_t                  verdict               [NUM_PORTS];
  logic                      cls_flow_lookup_valid;
  flow_key_t                 cls_flow_lookup_key;
  logic                      flow_cls_lookup_ready;
  logic                      flow_cls_rsp_valid;
  flow_rsp_t                 flow_cls_rsp;
  logic                      cls_acl_lookup_valid;
  flow_key_t                 cls_acl_lookup_key;
  logic                      acl_cls_rsp_valid;
  acl_rsp_t                  acl_cls_rsp;
  reg_req_t                  mmio_reg_req;
  logic                      mmio_reg_req_valid;
  logic                      reg_mmio_rsp_valid;
  reg_rsp_t                  reg_mmio_rsp;

  hep_classify #(
    .ACL_EN   (ACL_EN),
    .MAP_VLANS(MAP_VLANS)
  ) dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_func_ctrl          (cfg_func_ctrl),
    .cls_cfg_quiesce_ack    (cls_cfg_quiesce_ack),
    .cls_cfg_reset_ack      (cls_cfg_reset_ack),
    .parser0_cls_key_valid  (parser_valid[0]),
    .parser0_cls_key        (parser_key[0]),
    .cls_port0_verdict_valid(verdict_valid[0]),
    .cls_port0_verdict      (verdict[0]),
    .parser1_cls_key_valid  (parser_valid[1]),
    .parser1_cls_key        (parser_key[1]),
    .cls_port1_verdict_valid(verdict_valid[1]),
    .cls_port1_verdict      (verdict[1]),
    .cls_flow_lookup_valid  (cls_flow_lookup_valid),
    .cls_flow_lookup_key    (cls_flow_lookup_key),
    .flow_cls_lookup_ready  (flow_cls_lookup_ready),
    .flow_cls_rsp_valid     (flow_cls_rsp_valid),
    .flow_cls_rsp           (flow_cls_rsp),
    .cls_acl_lookup_valid   (cls_acl_lookup_valid),
    .cls_acl_lookup_key     (cls_acl_lookup_key),
    .acl_cls_rsp_valid      (acl_cls_rsp_valid),
    .acl_cls_rsp            (acl_cls_rsp),
    .mmio_reg_req           (mmio_reg_req),
    .mmio_reg_req_valid     (mmio_reg_req_valid),
    .reg_mmio_rsp_valid     (reg_mmio_rsp_valid),
    .reg_mmio_rsp           (reg_mmio_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Checks and watchdog
  // ===========================================================================

  verdict_model    model;
  key_stimulus     stimulus;
  int unsigned     errors;
  int unsigned     checks;
  longint unsigned cycle;
  longint unsigned watchdog_limit;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================

  // Tasks start and end just after a falling edge
  task automatic reg_write(logic [19:0] offset, logic [63:0] data, logic [7:0] byte_enable = '1);
    mmio_reg_req_valid       = 1'b1;
    mmio_reg_req.write       = 1'b1;
    mmio_reg_req.func        = '0;
    mmio_reg_req.vf_bar      = 1'b0;
    mmio_reg_req.offset      = offset;
    mmio_reg_req.byte_enable = byte_enable;
    mmio_reg_req.wdata       = data;
    @(negedge clk);
    mmio_reg_req_valid = 1'b0;
  endtask

  task automatic reg_read(logic [19:0] offset, output logic [63:0] data);
    int unsigned waited;
    mmio_reg_req_valid       = 1'b1;
    mmio_reg_req.write       = 1'b0;
    mmio_reg_req.func        = '0;
    mmio_reg_req.vf_bar      = 1'b0;
    mmio_reg_req.offset      = offset;
    mmio_reg_req.byte_enable = '1;
    @(negedge clk);
    mmio_reg_req_valid = 1'b0;
    waited             = 1;
    while (!reg_mmio_rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > REG_READ_MAX_CYCLES) begin
        check(1'b0, "register read not answered in time");
        data = '0;
        return;
      end
    end
    data = reg_mmio_rsp.rdata;
    @(negedge clk);
    check(!reg_mmio_rsp_valid, "second response to one read");
  endtask

  function automatic logic [19:0] map_offset(int port, int vlan);
    return PF_INSTMAP_BASE + 20'((port * 4096 + vlan) * 8);
  endfunction

  task automatic configure(bit flr_done);
    logic [63:0] data;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < VLANS; v++) begin
        map_entry_t entry;
        entry.valid = ($urandom_range(9) != 0);
        entry.func  = FUNC_W'($urandom_range(NUM_FUNC - 1));
        if ($urandom_range(3) == 0) begin
          // Two writes by byte lane
          reg_write(map_offset(p, slot_vlan(v)), {55'h0, entry.valid, 1'b0, entry.func}, 8'h01);
          reg_write(map_offset(p, slot_vlan(v)), {55'h0, entry.valid, 8'h0}, 8'h02);
        end else begin
          reg_write(map_offset(p, slot_vlan(v)), {55'h0, entry.valid, 1'b0, entry.func});
        end
        model.map[p*VLANS+v] = slot_vlan(v) < MAP_VLANS ? entry : '0;
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      action_t action;
      action.kind  = action_kind_e'($urandom_range(3));
      action.queue = LOCAL_QUEUE_W'($urandom_range(7));
      reg_write(PF_DEFACT_BASE + 20'(f * 8), {53'h0, action.queue, 6'h0, action.kind});
      model.default_action[f] = action;
    end
    for (int i = 0; i < 6; i++) begin
      int p;
      int v;
      int f;
      p = $urandom_range(1);
      v = $urandom_range(VLANS - 1);
      reg_read(map_offset(p, slot_vlan(v)), data);
      check(data == {55'h0, model.map[p*VLANS+v].valid, 1'b0, model.map[p*VLANS+v].func}, $sformatf(
            "instance map read %h", data));
      f = $urandom_range(NUM_FUNC - 1);
      reg_read(PF_DEFACT_BASE + 20'(f * 8), data);
      check(data == {53'h0, model.default_action[f].queue, 6'h0, model.default_action[f].kind},
            $sformatf("default action read %h", data));
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      cfg_func_ctrl.enable[f]      = ($urandom_range(7) != 0) || (f == 0);
      cfg_func_ctrl.bus_master[f]  = ($urandom_range(9) != 0);
      cfg_func_ctrl.quiesce_req[f] = ($urandom_range(19) == 0);
      cfg_func_ctrl.reset_req[f]   = ($urandom_range(19) == 0) && (f != 0);
    end
  endtask

  // ===========================================================================
  // Parsers
  // ===========================================================================

  verdict_t                          expected     [   NUM_PORTS] [$];
  logic            [FRAME_SEQ_W-1:0] next_seq     [   NUM_PORTS];
  int unsigned                       burst_left   [   NUM_PORTS];
  int unsigned                       gap_left     [   NUM_PORTS];
  bit                                traffic;
  int unsigned                       traffic_rate;
  longint unsigned                   keys_sent;
  int unsigned                       reason_seen  [NUM_COUNTERS];

  // Bursts of up to eight keys in consecutive cycles, then a gap of at least
  // twice the burst, so that each port stays within one key in three cycles
  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      parser_valid[p] <= 1'b0;
      if (rst_n && traffic) begin
        if (burst_left[p] == 0 && gap_left[p] == 0) begin
          burst_left[p] = $urandom_range(8, 1);
          gap_left[p]   = 2 * burst_left[p] + $urandom_range(traffic_rate, 0);
        end
        if (burst_left[p] != 0) begin
          key_rec_t rec;
          void'(stimulus.randomize());
          rec.port       = 1'(p);
          rec.seq        = next_seq[p]++;
          rec.status     = stimulus.status;
          rec.vlan_valid = (stimulus.vlan != 0);
          rec.vlan       = 12'(slot_vlan(int'(stimulus.vlan)));
          rec.key        = stimulus.key;
          rec.key.func   = '0;
          parser_valid[p] <= 1'b1;
          parser_key[p]   <= rec;
          expected[p].push_back(model.expect_verdict(rec, cfg_func_ctrl));
          keys_sent++;
          burst_left[p]--;
        end else begin
          gap_left[p]--;
        end
      end
    end
  end

  // ===========================================================================
  // Flow table and ACL responders
  // ===========================================================================

  typedef struct {
    longint unsigned due;
    flow_rsp_t flow;
    acl_rsp_t        acl;
  } answer_t;

  answer_t         flow_queue    [$];
  answer_t         acl_queue     [$];
  longint unsigned flow_last_due;
  longint unsigned acl_last_due;
  int unsigned     ready_percent;
  bit              held_valid;
  flow_key_t       held_key;
  flow_key_t       acl_issued    [$];
  longint unsigned lookups;
  longint unsigned lookup_cycles;

  // Ready falls only in every fourth cycle, at random
  always @(negedge clk) begin
    flow_cls_lookup_ready <= (cycle % 4 != 3) || ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && parser_valid[p]) begin
        check(dut.key_push_ready[p], $sformatf("port %0d: key FIFO full", p));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid) begin
        check(cls_flow_lookup_valid && (cls_flow_lookup_key == held_key),
              "flow lookup dropped or changed before ready");
      end
      held_valid <= cls_flow_lookup_valid && !flow_cls_lookup_ready;
      held_key   <= cls_flow_lookup_key;
      // The ACL lookup of a key leaves no later than its flow lookup is taken
      if (cls_acl_lookup_valid) begin
        check(ACL_EN, "ACL lookup without the ACL");
        acl_issued.push_back(cls_acl_lookup_key);
      end
      if (cls_flow_lookup_valid && flow_cls_lookup_ready) begin
        answer_t a;
        lookups++;
        a.due = cycle + longint'($urandom_range(9, 3));
        if (a.due <= flow_last_due) a.due = flow_last_due + 1;
        flow_last_due = a.due;
        a.flow        = flow_answer(cls_flow_lookup_key);
        flow_queue.push_back(a);
        if (ACL_EN) begin
          check(acl_issued.size() != 0, "flow lookup taken before the ACL lookup of its key");
          if (acl_issued.size() != 0) begin
            check(acl_issued.pop_front() == cls_flow_lookup_key, "ACL and flow keys differ");
          end
        end
      end
      check(acl_issued.size() <= 2, "ACL lookup without a flow lookup");
      if (cls_acl_lookup_valid && ACL_EN) begin
        answer_t a;
        a.due = cycle + longint'($urandom_range(12, 4));
        if (a.due <= acl_last_due) a.due = acl_last_due + 1;
        acl_last_due = a.due;
        a.acl        = acl_answer(cls_acl_lookup_key);
        acl_queue.push_back(a);
      end
    end
  end

  always @(negedge clk) begin
    flow_cls_rsp_valid <= 1'b0;
    acl_cls_rsp_valid  <= 1'b0;
    if ((flow_queue.size() != 0) && (flow_queue[0].due <= cycle)) begin
      flow_cls_rsp_valid <= 1'b1;
      flow_cls_rsp       <= flow_queue.pop_front().flow;
    end
    if ((acl_queue.size() != 0) && (acl_queue[0].due <= cycle)) begin
      acl_cls_rsp_valid <= 1'b1;
      acl_cls_rsp       <= acl_queue.pop_front().acl;
    end
  end

  // ===========================================================================
  // Verdicts
  // ===========================================================================

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && verdict_valid[p]) begin
        verdict_t want;
        if (expected[p].size() == 0) begin
          check(1'b0, $sformatf("port %0d: verdict without a key", p));
        end else begin
          want = expected[p].pop_front();
          reason_seen[verdict[p].reason]++;
          check(verdict[p] == want, $sformatf(
                "port %0d: verdict kind %0d func %0d queue %0d reason %0d, expected %0d %0d %0d %0d",
                p,
                verdict[p].kind,
                verdict[p].func,
                verdict[p].queue,
                verdict[p].reason,
                want.kind,
                want.func,
                want.queue,
                want.reason
                ));
        end
      end
    end
  end

  task automatic drain();
    int unsigned waited;
    traffic = 1'b0;
    waited  = 0;
    while ((expected[0].size() + expected[1].size()) != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        check(1'b0, "verdicts missing");
        break;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic run_traffic(int unsigned cycles, int unsigned rate, int unsigned ready);
    longint unsigned start_lookups;
    longint unsigned start_cycle;
    traffic_rate  = rate;
    ready_percent = ready;
    start_lookups = lookups;
    start_cycle   = cycle;
    traffic       = 1'b1;
    repeat (cycles) @(negedge clk);
    drain();
    lookup_cycles += cycle - start_cycle;
  endtask

  task automatic pf_reset();
    logic        [63:0] data;
    int unsigned        waited;
    cfg_func_ctrl.quiesce_req = '1;
    cfg_func_ctrl.reset_req   = '1;
    waited                    = 0;
    while (cls_cfg_reset_ack != '1) begin
      @(negedge clk);
      waited++;
      if (waited > 2048) begin
        check(1'b0, "PF FLR not acknowledged");
        break;
      end
    end
    cfg_func_ctrl.quiesce_req = '0;
    cfg_func_ctrl.reset_req   = '0;
    for (int i = 0; i < MAP_ENTRIES; i++) model.map[i] = '0;
    for (int f = 0; f < NUM_FUNC; f++) model.default_action[f] = '0;
    @(negedge clk);
    @(negedge clk);
    check(cls_cfg_reset_ack == '0, "reset acknowledge held after the request");
    reg_read(map_offset(1, 3), data);
    check(data == '0, "instance map survives PF FLR");
    reg_read(PF_DEFACT_BASE + 20'(64 * 8), data);
    check(data == '0, "default action survives PF FLR");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    model          = new();
    stimulus       = new();
    errors         = 0;
    checks         = 0;
    cycle          = 0;
    watchdog_limit = 400000;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    traffic       = 1'b0;
    traffic_rate  = 4;
    ready_percent = 100;
    for (int p = 0; p < NUM_PORTS; p++) begin
      next_seq[p]     = '0;
      burst_left[p]   = 0;
      gap_left[p]     = 0;
      parser_valid[p] = 1'b0;
      parser_key[p]   = '0;
    end
    cfg_func_ctrl      = '0;
    mmio_reg_req       = '0;
    mmio_reg_req_valid = 1'b0;
    flow_last_due      = 0;
    acl_last_due       = 0;
    held_valid         = 1'b0;
    for (int i = 0; i < MAP_ENTRIES; i++) model.map[i] = '0;
    for (int f = 0; f < NUM_FUNC; f++) model.default_action[f] = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Reset values: no instance, deliver to queue 0
    cfg_func_ctrl.enable     = '1;
    cfg_func_ctrl.bus_master = '1;
    run_traffic(300, 6, 100);
    // The instance map clears itself after reset
    repeat (8400) @(negedge clk);

    for (int phase = 0; phase < 12; phase++) begin
      configure(phase > 6);
      // Full rate in both ports with ready stalls, then lighter load
      run_traffic(3000, (phase % 3 == 0) ? 0 : 6, (phase % 2 == 0) ? 0 : 60);
      if (phase == 6) begin
        pf_reset();
        run_traffic(500, 2, 90);
      end
    end

    // Instance map writes during the scrub after a PF FLR are kept. A PF FLR
    // waits for the scrub of the one before, which needs up to 16,384 cycles
    // without traffic; PCIe leaves 100 ms between the two.
    repeat (17000) @(negedge clk);
    pf_reset();
    configure(1'b1);
    run_traffic(2000, 3, 90);

    $display("%0d keys, %0d lookups, reasons %p", keys_sent, lookups, reason_seen);
    check(keys_sent > 20000, "too few keys");
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (c inside {CNT_RX_DELIVERED, CNT_RX_FORWARDED, CNT_DROP_MALFORMED, CNT_DROP_NO_INSTANCE,
                    CNT_DROP_FLOW, CNT_DROP_VF_DISABLED}) begin
        check(reason_seen[c] > 0, $sformatf("no verdict with reason %0d", c));
      end
    end
    if (ACL_EN) check(reason_seen[CNT_DROP_ACL] > 0, "no ACL drop");
    if (!ACL_EN) check(reason_seen[CNT_DROP_ACL] == 0, "ACL drop without an ACL");
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
