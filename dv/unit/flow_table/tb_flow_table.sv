// =============================================================================
// tb_flow_table.sv : flow table against a reference table model
// =============================================================================

module tb_flow_table
  import hep_pkg::*;
#(
  parameter int BUCKETS = FLOW_BUCKETS
);

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Lookup outcome: miss, or hit with an action
  typedef struct packed {
    logic    hit;
    action_t action;
  } outcome_t;

  localparam logic [19:0] PF_WINDOW = 20'h4_0000;
  localparam logic [19:0] VF_WINDOW = 20'h0_0200;
  localparam int REG_KEY = 0;
  localparam int REG_SRC_HI = 1;
  localparam int REG_SRC_LO = 2;
  localparam int REG_DST_HI = 3;
  localparam int REG_DST_LO = 4;
  localparam int REG_ACTION = 5;
  localparam int REG_GO = 6;
  localparam int REG_STATUS = 7;
  localparam int REG_RESULT = 8;
  localparam int CAPACITY = 2 * BUCKETS * FLOW_WAYS;
  localparam int BUCKET_W = $clog2(BUCKETS);

  // Bucket numbers are written with the full table's width, and a smaller
  // table takes their low bits
  localparam logic [10:0] BUCKET_MASK = 11'(BUCKETS - 1);

  // CRC-32 over the key, most significant bit first, written bit by bit
  function automatic logic [31:0] key_crc(flow_key_t key);
    logic [          31:0] crc;
    logic [FLOW_KEY_W-1:0] bits;
    crc  = 32'hFFFF_FFFF;
    bits = key;
    for (int j = FLOW_KEY_W - 1; j >= 0; j--) begin
      logic feedback;
      feedback = crc[31] ^ bits[j];
      crc      = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  function automatic logic [21:0] key_buckets(flow_key_t key);
    logic [31:0] crc;
    crc = key_crc(key);
    return {11'(crc[16+:BUCKET_W]), 11'(crc[BUCKET_W-1:0])};
  endfunction

  // Table contents as software sees them, with the command in flight per key
  class flow_model;
    outcome_t    entries    [flow_key_t];
    outcome_t    pending_old[flow_key_t];
    outcome_t    pending_new[flow_key_t];
    int unsigned commits    [flow_key_t];
    flow_key_t   keys       [         $];

    function outcome_t current(flow_key_t key);
      outcome_t none;
      none = '0;
      return entries.exists(key) ? entries[key] : none;
    endfunction

    function bit pending(flow_key_t key);
      return pending_old.exists(key);
    endfunction

    function int unsigned commit_count(flow_key_t key);
      return commits.exists(key) ? commits[key] : 0;
    endfunction

    function void start(flow_key_t key, outcome_t after);
      pending_old[key] = current(key);
      pending_new[key] = after;
    endfunction

    function void set(flow_key_t key, outcome_t value);
      if (value.hit) begin
        if (!entries.exists(key)) keys.push_back(key);
        entries[key] = value;
      end else if (entries.exists(key)) begin
        entries.delete(key);
        foreach (keys[i]) begin
          if (keys[i] == key) begin
            keys.delete(i);
            break;
          end
        end
      end
      commits[key] = commit_count(key) + 1;
    endfunction

    function void finish(flow_key_t key, outcome_t value);
      set(key, value);
      pending_old.delete(key);
      pending_new.delete(key);
    endfunction

    // Entries of a function die at its reset
    function void kill_function(logic [FUNC_W-1:0] func);
      flow_key_t doomed[$];
      foreach (entries[key]) begin
        if (key.func == func) doomed.push_back(key);
      end
      foreach (doomed[i]) set(doomed[i], '0);
    endfunction

    function bit allowed(flow_key_t key, outcome_t seen, bit loose, outcome_t earlier);
      if (seen == current(key)) return 1'b1;
      if (!loose) return 1'b0;
      if (seen == earlier) return 1'b1;
      if (pending(key) && ((seen == pending_old[key]) || (seen == pending_new[key]))) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // Random keys and actions
  class key_source;
    rand logic         [       FUNC_W-1:0] func;
    rand logic                             ip_v6;
    rand logic         [              7:0] protocol;
    rand logic         [             15:0] src_port;
    rand logic         [             15:0] dst_port;
    rand logic         [            127:0] src_addr;
    rand logic         [            127:0] dst_addr;
    rand action_kind_e                     kind;
    rand logic         [LOCAL_QUEUE_W-1:0] queue;
    int unsigned                           func_max  = NUM_FUNC - 1;

    constraint c_func {func <= func_max;}
    constraint c_kind {kind inside {ACT_DELIVER, ACT_FORWARD, ACT_DROP};}

    function flow_key_t key();
      flow_key_t k;
      k.func     = func;
      k.ip_v6    = ip_v6;
      k.protocol = protocol;
      k.src_port = src_port;
      k.dst_port = dst_port;
      k.src_addr = ip_v6 ? src_addr : {96'h0, src_addr[31:0]};
      k.dst_addr = ip_v6 ? dst_addr : {96'h0, dst_addr[31:0]};
      return k;
    endfunction

    function action_t action();
      action_t a;
      a.kind  = kind;
      a.queue = queue;
      return a;
    endfunction
  endclass

  // Solves the port bits of a key over GF(2) so that it lands in two chosen
  // buckets. The CRC is affine in the key, so each port bit flips a fixed set
  // of hash bits.
  function automatic bit place_key(inout flow_key_t key, input logic [10:0] bucket0,
                                   input logic [10:0] bucket1);
    logic      [21:0] base;
    logic      [21:0] vec      [32];
    logic      [31:0] combo    [32];
    int               pivot    [22];
    bit               used     [32];
    logic      [21:0] target;
    logic      [31:0] solution;
    flow_key_t        probe;
    key.src_port = '0;
    key.dst_port = '0;
    base         = key_buckets(key);
    for (int i = 0; i < 32; i++) begin
      probe                            = key;
      {probe.src_port, probe.dst_port} = 32'(1) << i;
      vec[i]                           = key_buckets(probe) ^ base;
      combo[i]                         = 32'(1) << i;
      used[i]                          = 1'b0;
    end
    for (int b = 0; b < 22; b++) begin
      pivot[b] = -1;
      for (int i = 0; i < 32; i++) begin
        if (!used[i] && vec[i][b]) begin
          pivot[b] = i;
          used[i]  = 1'b1;
          break;
        end
      end
      if (pivot[b] >= 0) begin
        for (int j = 0; j < 32; j++) begin
          if ((j != pivot[b]) && vec[j][b]) begin
            vec[j]   = vec[j] ^ vec[pivot[b]];
            combo[j] = combo[j] ^ combo[pivot[b]];
          end
        end
      end
    end
    target   = base ^ {bucket1 & BUCKET_MASK, bucket0 & BUCKET_MASK};
    solution = '0;
    for (int b = 0; b < 22; b++) begin
      if (target[b]) begin
        if (pivot[b] < 0) return 1'b0;
        target   = target ^ vec[pivot[b]];
        solution = solution ^ combo[pivot[b]];
      end
    end
    {key.src_port, key.dst_port} = solution;
    return key_buckets(key) == {bucket1 & BUCKET_MASK, bucket0 & BUCKET_MASK};
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                      clk;
  logic                      rst_n;
  func_ctrl_t                cfg_func_ctrl;
  logic       [NUM_FUNC-1:0] flow_cfg_quiesce_ack;
  logic       [NUM_FUNC-1:0] flow_cfg_reset_ack;
  logic                      cls_flow_lookup_valid;
  flow_key_t                 cls_flow_lookup_key;
  logic                      flow_cls_lookup_ready;
  logic                      flow_cls_rsp_valid;
  flow_rsp_t                 flow_cls_rsp;
  reg_req_t                  mmio_reg_req;
  logic                      mmio_reg_req_valid;
  logic                      reg_mmio_rsp_valid;
  reg_rsp_t                  reg_mmio_rsp;

  hep_flow_table #(
    .BUCKETS(BUCKETS)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_func_ctrl        (cfg_func_ctrl),
    .flow_cfg_quiesce_ack (flow_cfg_quiesce_ack),
    .flow_cfg_reset_ack   (flow_cfg_reset_ack),
    .cls_flow_lookup_valid(cls_flow_lookup_valid),
    .cls_flow_lookup_key  (cls_flow_lookup_key),
    .flow_cls_lookup_ready(flow_cls_lookup_ready),
    .flow_cls_rsp_valid   (flow_cls_rsp_valid),
    .flow_cls_rsp         (flow_cls_rsp),
    .mmio_reg_req         (mmio_reg_req),
    .mmio_reg_req_valid   (mmio_reg_req_valid),
    .reg_mmio_rsp_valid   (reg_mmio_rsp_valid),
    .reg_mmio_rsp         (reg_mmio_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Checks and watchdog
  // ===========================================================================

  flow_model       model;
  key_source       source;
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

  logic [63:0] staged      [NUM_FUNC][6];
  bit          staged_known[NUM_FUNC][6];

  function automatic logic [19:0] reg_offset(int issuer, int index);
    return (issuer == PF_FUNC) ? PF_WINDOW + 20'(index * 8) : VF_WINDOW + 20'(index * 8);
  endfunction

  // Every task starts and ends just after a falling edge, so that requests
  // go out in consecutive cycles
  task automatic reg_write(int issuer, int index, logic [63:0] data, logic [7:0] byte_enable = '1);
    mmio_reg_req_valid       = 1'b1;
    mmio_reg_req.write       = 1'b1;
    mmio_reg_req.func        = FUNC_W'(issuer);
    mmio_reg_req.vf_bar      = (issuer != PF_FUNC);
    mmio_reg_req.offset      = reg_offset(issuer, index);
    mmio_reg_req.byte_enable = byte_enable;
    mmio_reg_req.wdata       = data;
    @(negedge clk);
    mmio_reg_req_valid = 1'b0;
  endtask

  task automatic reg_read(int issuer, int index, output logic [63:0] data);
    int unsigned waited;
    mmio_reg_req_valid       = 1'b1;
    mmio_reg_req.write       = 1'b0;
    mmio_reg_req.func        = FUNC_W'(issuer);
    mmio_reg_req.vf_bar      = (issuer != PF_FUNC);
    mmio_reg_req.offset      = reg_offset(issuer, index);
    mmio_reg_req.byte_enable = '1;
    mmio_reg_req.wdata       = '0;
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

  // Reads follow the register layout of the command window
  function automatic logic [5:0][63:0] key_regs(flow_key_t key, action_t action);
    logic [5:0][63:0] regs;
    regs[REG_KEY] = {
      key.dst_port, key.src_port, 8'h0, key.protocol, 7'h0, key.ip_v6, 1'b0, key.func
    };
    regs[REG_SRC_HI] = key.src_addr[127:64];
    regs[REG_SRC_LO] = key.src_addr[63:0];
    regs[REG_DST_HI] = key.dst_addr[127:64];
    regs[REG_DST_LO] = key.dst_addr[63:0];
    regs[REG_ACTION] = {53'h0, action.queue, 6'h0, action.kind};
    return regs;
  endfunction

  task automatic stage(int issuer, flow_key_t key, action_t action);
    logic [5:0][63:0] regs;
    regs = key_regs(key, action);
    for (int r = 0; r < 6; r++) begin
      if (!staged_known[issuer][r] || (staged[issuer][r] != regs[r])) begin
        reg_write(issuer, r, regs[r]);
        staged[issuer][r]       = regs[r];
        staged_known[issuer][r] = 1'b1;
      end
    end
  endtask

  // ===========================================================================
  // Commands
  // ===========================================================================

  typedef struct {
    flow_op_e    op;
    flow_key_t   key;
    action_t     action;
    logic [15:0] cookie;
    bit          tracked;
  } command_t;

  command_t               outstanding       [NUM_FUNC] [$];
  bit                     full_needs_load;
  int unsigned            hot_moves;
  int unsigned            path_depths       [       4];
  int unsigned            moves_in_command;
  int unsigned            generation_stalls;
  bit                     urgent_before;
  bit                     measure_busy;
  longint unsigned        busy_cycles;
  longint unsigned        busy_accepts;
  flow_key_t              burst_keys        [NUM_FUNC];
  action_t                burst_actions     [NUM_FUNC];
  int unsigned            result_counts     [       8];
  logic            [15:0] next_cookie;

  function automatic outcome_t hit_with(action_t action);
    outcome_t o;
    o.hit    = 1'b1;
    o.action = action;
    return o;
  endfunction

  // Queues a command. A tracked command opens the old-or-new window of its key.
  task automatic issue(int issuer, flow_op_e op, flow_key_t key, action_t action,
                       bit tracked = 1'b1);
    command_t command;
    stage(issuer, key, action);
    command.op      = op;
    command.key     = key;
    command.action  = action;
    command.cookie  = next_cookie++;
    command.tracked = tracked;
    if (tracked) begin
      model.start(key, (op == FLOW_OP_DELETE) ? outcome_t'('0) : hit_with(action));
    end
    outstanding[issuer].push_back(command);
    reg_write(issuer, REG_GO, {32'h0, command.cookie, 14'h0, 2'(op)});
  endtask

  // Pops one result and checks its code against the reference
  task automatic collect(int issuer, output bit got, output flow_result_e result);
    logic     [63:0] data;
    command_t        command;
    reg_read(issuer, REG_RESULT, data);
    got    = data[63];
    result = flow_result_e'(data[2:0]);
    if (!got) begin
      check(data == '0, $sformatf("empty FC_RESULT reads %h", data));
      return;
    end
    if (outstanding[issuer].size() == 0) begin
      check(1'b0, $sformatf("function %0d: result %0d with nothing outstanding", issuer, result));
      return;
    end
    command = outstanding[issuer].pop_front();
    result_counts[result]++;
    check(data[31:16] == command.cookie, $sformatf(
          "function %0d: cookie %h, expected %h", issuer, data[31:16], command.cookie));
    if (!command.tracked) return;
    if (command.op == FLOW_OP_DELETE) begin
      check(result == (model.current(command.key).hit ? FLOW_RES_DELETED : FLOW_RES_NOT_FOUND),
            $sformatf("delete result %0d", result));
      model.finish(command.key, '0);
    end else if (model.current(command.key).hit) begin
      check(result == FLOW_RES_UPDATED, $sformatf("update result %0d", result));
      model.finish(command.key, hit_with(command.action));
    end else begin
      check(result inside {FLOW_RES_INSERTED, FLOW_RES_FULL}, $sformatf("insert result %0d", result
            ));
      if ((result == FLOW_RES_FULL) && full_needs_load) begin
        check(model.entries.size() > CAPACITY / 2, "table full at low load");
      end
      model.finish(command.key, (result == FLOW_RES_FULL) ? outcome_t'('0) : hit_with(command.action
                   ));
    end
  endtask

  task automatic drain(int issuer, int unsigned limit = 2000);
    bit           got;
    flow_result_e result;
    int unsigned  tries;
    tries = 0;
    while (outstanding[issuer].size() != 0) begin
      collect(issuer, got, result);
      if (!got) begin
        repeat (4) @(negedge clk);
        tries++;
        if (tries > limit) begin
          check(1'b0, $sformatf("function %0d: result missing", issuer));
          return;
        end
      end
    end
  endtask

  task automatic read_status(int issuer, output int unsigned free, output int unsigned discarded);
    logic [63:0] data;
    reg_read(issuer, REG_STATUS, data);
    free      = data[4:0];
    discarded = data[47:32];
  endtask

  // ===========================================================================
  // Lookups
  // ===========================================================================

  typedef struct {
    flow_key_t   key;
    bit          loose;
    outcome_t    earlier;
    int unsigned commits;
  } lookup_t;

  int unsigned     lookup_percent;
  bit              lookup_hot_only;
  flow_key_t       hot_key;
  lookup_t         in_flight              [$];
  longint unsigned lookups_accepted;
  longint unsigned lookups_offered_cycles;
  longint unsigned lookup_hits;
  longint unsigned hot_checks;
  bit              lookup_enable;

  function automatic flow_key_t pick_key();
    int unsigned choice;
    choice = $urandom_range(99);
    if (lookup_hot_only) return hot_key;
    if ((choice < 70) && (model.keys.size() != 0)) begin
      return model.keys[$urandom_range(model.keys.size()-1)];
    end
    void'(source.randomize());
    return source.key();
  endfunction

  // Valid holds with its key until ready
  always @(negedge clk) begin
    if (!rst_n || !lookup_enable) begin
      cls_flow_lookup_valid <= 1'b0;
    end else if (!(cls_flow_lookup_valid && !flow_cls_lookup_ready)) begin
      if ($urandom_range(99) < lookup_percent) begin
        cls_flow_lookup_valid <= 1'b1;
        cls_flow_lookup_key   <= pick_key();
      end else begin
        cls_flow_lookup_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cls_flow_lookup_valid) begin
      lookups_offered_cycles++;
    end
    if (rst_n && cls_flow_lookup_valid && flow_cls_lookup_ready) begin
      lookup_t l;
      l.key     = cls_flow_lookup_key;
      l.earlier = model.current(l.key);
      l.loose   = model.pending(l.key);
      l.commits = model.commit_count(l.key);
      in_flight.push_back(l);
      lookups_accepted++;
    end
    if (rst_n && flow_cls_rsp_valid) begin
      lookup_t  l;
      outcome_t seen;
      if (in_flight.size() == 0) begin
        check(1'b0, "lookup response without a lookup");
      end else begin
        l           = in_flight.pop_front();
        seen.hit    = flow_cls_rsp.hit;
        seen.action = flow_cls_rsp.hit ? flow_cls_rsp.action : '0;
        l.loose     = l.loose || model.pending(l.key) || (l.commits != model.commit_count(l.key));
        if (seen.hit) lookup_hits++;
        if (lookup_hot_only) hot_checks++;
        check(model.allowed(l.key, seen, l.loose, l.earlier), $sformatf(
              "lookup func %0d port %h/%h: hit %b action %h, expected %b %h%s",
              l.key.func,
              l.key.src_port,
              l.key.dst_port,
              seen.hit,
              seen.action,
              model.current(
                l.key
              ).hit,
              model.current(
                l.key
              ).action,
              l.loose ? " (in flight)" : ""
              ));
      end
    end
  end

  task automatic lookups_settle();
    bit saved;
    saved         = lookup_enable;
    lookup_enable = 1'b0;
    repeat (12) @(negedge clk);
    check(in_flight.size() == 0, "lookups without a response");
    lookup_enable = saved;
  endtask

  // ===========================================================================
  // Function resets
  // ===========================================================================

  task automatic function_reset(int func, int unsigned ack_limit = 4096);
    int unsigned                waited;
    logic        [NUM_FUNC-1:0] funcs;
    funcs = (func == PF_FUNC) ? '1 : (NUM_FUNC'(1) << func);
    @(negedge clk);
    cfg_func_ctrl.quiesce_req |= funcs;
    waited = 0;
    while ((flow_cfg_quiesce_ack & funcs) != funcs) begin
      @(negedge clk);
      waited++;
      if (waited > 64) begin
        check(1'b0, "quiesce not acknowledged");
        break;
      end
    end
    cfg_func_ctrl.quiesced |= funcs;
    cfg_func_ctrl.reset_req |= funcs;
    waited = 0;
    while ((flow_cfg_reset_ack & funcs) != funcs) begin
      @(negedge clk);
      waited++;
      if (waited > ack_limit) begin
        check(1'b0, $sformatf("reset of function %0d not acknowledged", func));
        break;
      end
    end
    // The reference drops the function's entries when the reset is acknowledged
    if (func == PF_FUNC) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        model.kill_function(FUNC_W'(f));
        outstanding[f].delete();
        for (int r = 0; r < 6; r++) staged_known[f][r] = 1'b0;
      end
    end else begin
      model.kill_function(FUNC_W'(func));
      outstanding[func].delete();
      for (int r = 0; r < 6; r++) staged_known[func][r] = 1'b0;
    end
    cfg_func_ctrl.quiesce_req &= ~funcs;
    cfg_func_ctrl.quiesced &= ~funcs;
    cfg_func_ctrl.reset_req &= ~funcs;
    @(negedge clk);
    @(negedge clk);
    check((flow_cfg_reset_ack & funcs) == '0, "reset acknowledge held after the request");
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // Fills the table through the PF up to the given number of entries
  task automatic fill(int unsigned target, int unsigned batch = 8);
    while (model.entries.size() + outstanding[PF_FUNC].size() < target) begin
      void'(source.randomize());
      issue(PF_FUNC, FLOW_OP_INSERT, source.key(), source.action());
      if (outstanding[PF_FUNC].size() >= batch) drain(PF_FUNC);
    end
    drain(PF_FUNC);
  endtask

  function automatic int unsigned commands_in_flight();
    int unsigned count;
    count = 0;
    for (int f = 0; f < NUM_FUNC; f++) count += outstanding[f].size();
    return count;
  endfunction

  // Random inserts, updates and deletes from the PF and from VFs
  task automatic churn(int unsigned commands);
    for (int unsigned n = 0; n < commands; n++) begin
      int unsigned choice;
      int          issuer;
      flow_key_t   key;
      choice = $urandom_range(99);
      if ((choice < 40) && (model.keys.size() != 0)) begin
        key = model.keys[$urandom_range(model.keys.size()-1)];
      end else begin
        void'(source.randomize());
        key = source.key();
      end
      if (model.pending(key)) continue;
      // Commands in flight stay within the command FIFO, as software keeps
      // them by the free count. A small table answers full only after its
      // longest search, and the FIFO would fill.
      if (commands_in_flight() >= FLOW_CMD_DEPTH) begin
        for (int f = 0; f < NUM_FUNC; f++) drain(f);
      end
      issuer = (key.func == PF_FUNC || $urandom_range(1)) ? PF_FUNC : int'(key.func);
      void'(source.randomize());
      if ((choice < 25) || (choice >= 90)) begin
        issue(issuer, FLOW_OP_DELETE, key, source.action());
      end else begin
        issue(issuer, FLOW_OP_INSERT, key, source.action());
      end
      if (outstanding[issuer].size() >= 6) drain(issuer);
      if ($urandom_range(15) == 0) begin
        for (int f = 0; f < NUM_FUNC; f++) drain(f);
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) drain(f);
  endtask

  task automatic scenario_random();
    int unsigned load;
    lookup_percent  = 90;
    lookup_enable   = 1'b1;
    source.func_max = NUM_FUNC - 1;
    churn(400);
    fill(CAPACITY * 9 / 10);
    load = model.entries.size();
    $display("load %0d of %0d entries", load, CAPACITY);
    check(load >= CAPACITY * 88 / 100, $sformatf("load %0d below 88%%", load));
    churn(1500);
    lookups_settle();
    // Every entry still answers
    lookup_percent = 100;
    repeat (3000) @(negedge clk);
    lookups_settle();
  endtask

  // Looks up one key in every cycle for a while
  task automatic probe(flow_key_t key, int unsigned cycles);
    hot_key         = key;
    lookup_hot_only = 1'b1;
    repeat (cycles) @(negedge clk);
    lookup_hot_only = 1'b0;
  endtask

  // Inserts a key placed in two chosen buckets
  task automatic insert_at(logic [10:0] bucket0, logic [10:0] bucket1, output flow_key_t key);
    void'(source.randomize());
    key = source.key();
    check(place_key(key, bucket0, bucket1), "key placement");
    issue(PF_FUNC, FLOW_OP_INSERT, key, source.action());
    drain(PF_FUNC);
  endtask

  // Displacement chains with the moved key looked up in every cycle
  task automatic scenario_displace();
    flow_key_t    filler    [$];
    flow_key_t    key;
    flow_key_t    chain_key;
    bit           got;
    flow_result_e result;
    logic [10:0] b0, c, k1, d, e;
    logic [10:0] p, q, q2, r, t;
    int unsigned moves_before;
    b0              = 11'h123;
    c               = 11'h456;
    k1              = 11'h789;
    d               = 11'h2AB;
    e               = 11'h3CD;
    source.func_max = 0;
    full_needs_load = 1'b0;
    lookup_percent  = 100;
    lookup_enable   = 1'b1;

    // Two moves. The hot key sits in b0 with alternate k1. b0 and c hold
    // keys of the pair (b0, c) only, k1 holds keys whose other bucket d has
    // one free way, and e is full so that the path must pass k1.
    insert_at(b0, k1, hot_key);
    for (int i = 0; i < 7; i++) insert_at(b0, c, key);
    for (int i = 0; i < 4; i++) begin
      insert_at(d, e, key);
      filler.push_back(key);
    end
    for (int i = 0; i < 4; i++) insert_at(d, k1, key);
    for (int i = 0; i < 4; i++) insert_at(d, e, key);
    issue(PF_FUNC, FLOW_OP_DELETE, filler[0], source.action());
    drain(PF_FUNC);
    lookup_hot_only = 1'b1;
    hot_moves       = 0;
    insert_at(b0, c, key);
    lookup_hot_only = 1'b0;
    check(result_counts[FLOW_RES_FULL] == 0, "two-move insert refused");
    check(hot_moves == 1, $sformatf("hot key moved %0d times in a two-move path", hot_moves));
    check(path_depths[2] == 1, $sformatf("%0d two-move paths", path_depths[2]));

    // The pair (b0, c) is now closed: every entry of both buckets has the
    // other as alternate
    insert_at(b0, c, key);
    check(result_counts[FLOW_RES_FULL] == 1, "closed bucket pair accepted a key");

    // Three moves. The chain key sits in p with alternate q2, q2 holds keys
    // whose other bucket r is full, and the keys of r have alternate t, free.
    p  = 11'h511;
    q  = 11'h622;
    q2 = 11'h733;
    r  = 11'h044;
    t  = 11'h155;
    insert_at(p, q2, chain_key);
    for (int i = 0; i < 7; i++) insert_at(p, q, key);
    for (int i = 0; i < 4; i++) insert_at(r, t, key);
    for (int i = 0; i < 4; i++) insert_at(r, q2, key);
    lookup_hot_only = 1'b1;
    hot_key         = chain_key;
    hot_moves       = 0;
    moves_before    = path_depths[3];
    insert_at(p, q, key);
    lookup_hot_only = 1'b0;
    check(result_counts[FLOW_RES_FULL] == 1, "three-move insert refused");
    check(hot_moves == 1, $sformatf("chain key moved %0d times in a three-move path", hot_moves));
    check(path_depths[3] == moves_before + 1, "no three-move path taken");
    $display("paths: %0d of one move, %0d of two, %0d of three; %0d checks of the moved keys",
             path_depths[1], path_depths[2], path_depths[3], hot_checks);

    // Every key of the scenario is found
    repeat (500) @(negedge clk);
    lookups_settle();
    collect(PF_FUNC, got, result);
    check(!got, "result without a command");
  endtask

  // White-box count of writes of the hot key to a new place


  always @(posedge clk) begin
    if (rst_n && dut.u_store.ram_write && dut.u_store.engine_store_entry.valid &&
        (dut.u_store.engine_store_entry.key == hot_key) && lookup_hot_only &&
        model.entries.exists(
        hot_key
      ) && !model.pending(
        hot_key
      )) begin
      hot_moves++;
    end
    // Moves are the writes of entries already in the table; the write of the
    // new entry ends the chain
    if (rst_n && dut.u_store.ram_write && dut.u_store.engine_store_entry.valid) begin
      if (dut.u_engine.engine_store_entry.key == dut.u_engine.cmd_q.key) begin
        if (moves_in_command != 0) path_depths[moves_in_command]++;
        moves_in_command = 0;
      end else if (dut.u_engine.cmd_active_q) begin
        moves_in_command++;
      end
    end
  end


  // Result codes, result FIFO overflow, command FIFO overflow
  task automatic scenario_results();
    flow_key_t                 key;
    action_t                   action;
    bit                        got;
    flow_result_e              result;
    int unsigned               free;
    int unsigned               discarded;
    int unsigned               results_seen;
    int unsigned               discards_seen;
    logic         [63:0]       data;
    logic         [ 5:0][63:0] regs;

    lookup_percent       = 50;
    lookup_enable        = 1'b1;
    source.func_max      = NUM_FUNC - 1;
    cfg_func_ctrl.enable = '1;

    // Inserted, updated, deleted, not found
    void'(source.randomize());
    key      = source.key();
    key.func = 7'd5;
    action   = source.action();
    issue(5, FLOW_OP_INSERT, key, action);
    drain(5);
    issue(5, FLOW_OP_INSERT, key, source.action());
    drain(5);
    issue(5, FLOW_OP_DELETE, key, action);
    drain(5);
    issue(5, FLOW_OP_DELETE, key, action);
    drain(5);
    check(
      result_counts[FLOW_RES_INSERTED] == 1 && result_counts[FLOW_RES_UPDATED] == 1 &&
          result_counts[FLOW_RES_DELETED] == 1 && result_counts[FLOW_RES_NOT_FOUND] == 1,
      "result codes");

    // A VF names itself whatever FC_KEY holds
    key.func = 7'd9;
    issue(9, FLOW_OP_INSERT, key, action);
    drain(9);
    regs = key_regs(key, action);
    reg_write(9, REG_KEY, regs[REG_KEY] | 64'h7F);
    staged_known[9][REG_KEY] = 1'b0;
    issue(9, FLOW_OP_DELETE, key, action);
    drain(9);

    // Staging reads back its fields
    reg_write(3, REG_ACTION, '1);
    reg_read(3, REG_ACTION, data);
    check(data == 64'h703, $sformatf("FC_ACTION reads %h", data));
    reg_write(3, REG_SRC_LO, 64'h1122_3344_5566_7788, 8'h0F);
    reg_write(3, REG_SRC_LO, 64'hAAAA_BBBB_CCCC_DDDD, 8'hF0);
    reg_read(3, REG_SRC_LO, data);
    check(data == 64'hAAAA_BBBB_5566_7788, $sformatf("FC_SRC_LO byte lanes read %h", data));
    staged_known[3][REG_ACTION] = 1'b0;
    staged_known[3][REG_SRC_LO] = 1'b0;

    // Denied: a function that does not exist
    cfg_func_ctrl.enable[40]    = 1'b0;
    key.func                    = 7'd40;
    issue(PF_FUNC, FLOW_OP_INSERT, key, action, 1'b0);
    key.func = 7'd100;
    issue(PF_FUNC, FLOW_OP_INSERT, key, action, 1'b0);
    drain(PF_FUNC);
    check(result_counts[FLOW_RES_DENIED] == 2, "denied results");
    cfg_func_ctrl.enable[40] = 1'b1;

    // Result FIFO of eight: the ninth and tenth results are dropped
    for (int i = 0; i < 10; i++) begin
      void'(source.randomize());
      key      = source.key();
      key.func = 7'd7;
      issue(7, FLOW_OP_INSERT, key, source.action());
    end
    repeat (400) @(negedge clk);
    results_seen = 0;
    for (int i = 0; i < 10; i++) begin
      collect(7, got, result);
      if (got) results_seen++;
    end
    check(results_seen == 8, $sformatf("%0d results kept of 10", results_seen));
    // The two dropped commands still took effect
    for (int i = 0; i < 2; i++) begin
      command_t command;
      command = outstanding[7].pop_front();
      model.finish(command.key, hit_with(command.action));
    end

    // Command FIFO overflow: one GO from each of 48 VFs in consecutive cycles
    // while lookups hold the engine to one slot in four
    lookup_percent = 100;
    for (int f = 1; f <= 48; f++) begin
      void'(source.randomize());
      burst_keys[f]      = source.key();
      burst_keys[f].func = 7'(f);
      burst_actions[f]   = source.action();
      stage(f, burst_keys[f], burst_actions[f]);
    end
    read_status(PF_FUNC, free, discarded);
    check(free == FLOW_CMD_DEPTH, $sformatf("free slots %0d when idle", free));
    for (int f = 1; f <= 48; f++) begin
      issue(f, FLOW_OP_INSERT, burst_keys[f], burst_actions[f]);
    end
    repeat (2000) @(negedge clk);
    results_seen  = 0;
    discards_seen = 0;
    for (int f = 1; f <= 48; f++) begin
      collect(f, got, result);
      read_status(f, free, discarded);
      check(got != (discarded == 1), $sformatf(
            "function %0d: result %b, discards %0d", f, got, discarded));
      if (got) results_seen++;
      if (discarded == 1) begin
        command_t command;
        discards_seen++;
        command = outstanding[f].pop_front();
        model.finish(command.key, '0);
      end
    end
    $display("command FIFO: %0d executed, %0d discarded", results_seen, discards_seen);
    check(discards_seen > 0, "no command found the FIFO full");
    check(results_seen >= FLOW_CMD_DEPTH, "fewer commands executed than the FIFO holds");
    lookups_settle();
    lookup_percent = 100;
    repeat (1000) @(negedge clk);
    lookups_settle();
  endtask

  `include "tb_flow_table_protocol.svh"

  // Function resets, stale commands and generation reuse
  task automatic scenario_reset();
    flow_key_t           key;
    flow_key_t           vf_keys   [2];
    flow_key_t           round_keys[$];
    action_t             action;
    flow_key_t           old_keys  [$];
    bit                  got;
    flow_result_e        result;
    logic         [63:0] data;
    int unsigned         free;
    int unsigned         discarded;

    lookup_percent  = 70;
    lookup_enable   = 1'b1;
    source.func_max = NUM_FUNC - 1;

    // Entries of VF 3 and VF 4, then a reset of VF 3
    for (int i = 0; i < 40; i++) begin
      void'(source.randomize());
      key      = source.key();
      key.func = 7'(3 + (i % 2));
      issue(3 + (i % 2), FLOW_OP_INSERT, key, source.action());
      drain(3 + (i % 2));
      if (key.func == 3) old_keys.push_back(key);
    end
    reg_write(3, REG_SRC_HI, 64'h1234);
    function_reset(3);
    reg_read(3, REG_SRC_HI, data);
    check(data == '0, "staging survives a function reset");
    staged_known[3][REG_SRC_HI] = 1'b0;
    repeat (200) @(negedge clk);

    // Old keys of VF 3 miss
    for (int i = 0; i < 5; i++) probe(old_keys[i], 20);

    // Stale commands. Fifteen PF commands fill the FIFO, VF 6 queues two
    // inserts behind them and is reset before they run.
    lookup_percent = 100;
    void'(source.randomize());
    key      = source.key();
    key.func = 7'd0;
    action   = source.action();
    stage(PF_FUNC, key, action);
    for (int i = 0; i < 15; i++) issue(PF_FUNC, FLOW_OP_INSERT, key, action);
    for (int i = 0; i < 2; i++) begin
      void'(source.randomize());
      vf_keys[i]      = source.key();
      vf_keys[i].func = 7'd6;
      issue(6, FLOW_OP_INSERT, vf_keys[i], source.action(), 1'b0);
    end
    read_status(PF_FUNC, free, discarded);
    check(free <= 1, $sformatf("%0d free slots behind the PF commands", free));
    function_reset(6);
    drain(PF_FUNC);
    repeat (100) @(negedge clk);
    collect(6, got, result);
    check(!got, "a result of a command queued before its function's reset");
    read_status(6, free, discarded);
    check(discarded == 0, "discard count survives the reset");
    for (int i = 0; i < 2; i++) probe(vf_keys[i], 40);

    // Re-insert an old key of VF 3: it is new, not an update
    key = old_keys[0];
    issue(3, FLOW_OP_INSERT, key, source.action());
    drain(3);
    issue(3, FLOW_OP_DELETE, key, source.action());
    drain(3);

    // Forty resets of VF 5, each after new entries, first with few lookups
    // and then with a lookup offered every cycle. No raise may wait for the
    // sweep, so every reset is acknowledged within a few cycles.
    for (int round = 0; round < 40; round++) begin
      lookup_percent = (round < 20) ? 30 : 100;
      for (int i = 0; i < 4; i++) begin
        void'(source.randomize());
        key      = source.key();
        key.func = 7'd5;
        issue(5, FLOW_OP_INSERT, key, source.action());
        round_keys.push_back(key);
      end
      drain(5);
      function_reset(5, RESET_ACK_MAX);
      // Keys of the round that carried the generation value now current
      if (round >= 16) begin
        for (int i = 0; i < 4; i++) probe(round_keys[(round-16)*4+i], 8);
      end
    end
    check(generation_stalls == 0, "a generation raise waited for the sweep");
    $display("generation raises that waited: %0d", generation_stalls);

    // PF FLR clears everything
    lookup_percent = 60;
    for (int i = 0; i < 30; i++) begin
      void'(source.randomize());
      issue(PF_FUNC, FLOW_OP_INSERT, source.key(), source.action());
      drain(PF_FUNC);
    end
    function_reset(PF_FUNC);
    read_status(PF_FUNC, free, discarded);
    check(free == FLOW_CMD_DEPTH, "command FIFO not empty after PF FLR");
    lookup_percent = 100;
    repeat (500) @(negedge clk);
    lookups_settle();
    for (int i = 0; i < 30; i++) begin
      void'(source.randomize());
      issue(PF_FUNC, FLOW_OP_INSERT, source.key(), source.action());
      drain(PF_FUNC);
    end
    repeat (500) @(negedge clk);
    lookups_settle();
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.u_engine.sweep_urgent && !urgent_before) begin
      generation_stalls++;
    end
    urgent_before <= dut.u_engine.sweep_urgent;
    if (rst_n && measure_busy && dut.u_engine.engine_busy) begin
      busy_cycles++;
      if (cls_flow_lookup_valid && flow_cls_lookup_ready) busy_accepts++;
    end
  end

  // Lookup capacity with the engine busy, and the insert rate at 90% load
  task automatic scenario_rate();
    bit           got;
    flow_result_e result;
    flow_key_t    key;
    int unsigned  late;

    lookup_percent  = 30;
    lookup_enable   = 1'b1;
    source.func_max = NUM_FUNC - 1;
    fill(CAPACITY * 9 / 10, 8);
    $display("load %0d of %0d entries", model.entries.size(), CAPACITY);

    // Capacity: lookups offered in every cycle while every VF queues inserts
    lookup_percent = 100;
    lookups_settle();
    measure_busy = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int f = 1; f < NUM_FUNC; f++) begin
        int unsigned free;
        int unsigned discarded;
        void'(source.randomize());
        key      = source.key();
        key.func = 7'(f);
        stage(f, key, source.action());
        read_status(f, free, discarded);
        while (free < 2) begin
          repeat (8) @(negedge clk);
          read_status(f, free, discarded);
        end
        issue(f, FLOW_OP_INSERT, key, source.action());
      end
      for (int f = 1; f < NUM_FUNC; f++) drain(f);
    end
    measure_busy = 1'b0;
    $display("lookup capacity with the engine busy: %0d of %0d cycles (%.3f)", busy_accepts,
             busy_cycles, real'(busy_accepts) / real'(busy_cycles));
    check(busy_cycles > 1000, "engine busy for too short a time to measure");
    check(real'(busy_accepts) >= 0.75 * real'(busy_cycles) - 2.0, "lookup capacity below 0.75");

    // Rate: lookups at 0.661 per cycle, one insert or delete every 256 cycles,
    // and the result of each must be ready before the next is sent
    lookup_percent = 66;
    late           = 0;
    for (int n = 0; n < 300; n++) begin
      longint unsigned start;
      start = cycle;
      if (n % 2 == 0) begin
        void'(source.randomize());
        issue(PF_FUNC, FLOW_OP_INSERT, source.key(), source.action());
      end else begin
        key = model.keys[$urandom_range(model.keys.size()-1)];
        issue(PF_FUNC, FLOW_OP_DELETE, key, source.action());
      end
      while (cycle < start + 250) @(negedge clk);
      collect(PF_FUNC, got, result);
      if (!got) late++;
      drain(PF_FUNC);
    end
    $display("rate: %0d of 300 commands not done within 256 cycles", late);
    check(late == 0, "command backlog at one command per 256 cycles");
    lookups_settle();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string scenario;
    full_needs_load = 1'b1;
    model           = new();
    source          = new();
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    next_cookie     = 16'h100;
    watchdog_limit  = 3_000_000;
    lookup_percent  = 0;
    lookup_hot_only = 1'b0;
    lookup_enable   = 1'b0;
    foreach (staged_known[f, r]) staged_known[f][r] = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    void'($value$plusargs("watchdog=%d", watchdog_limit));

    cfg_func_ctrl            = '0;
    cfg_func_ctrl.enable     = '1;
    cfg_func_ctrl.bus_master = '1;
    mmio_reg_req             = '0;
    mmio_reg_req_valid       = 1'b0;
    cls_flow_lookup_valid    = 1'b0;
    cls_flow_lookup_key      = '0;
    rst_n                    = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case (scenario)
      "random":   scenario_random();
      "displace": scenario_displace();
      "results":  scenario_results();
      "reset":    scenario_reset();
      "rate":     scenario_rate();
      "reset_burst": scenario_reset_burst();
      "sweep_split": scenario_sweep_split();
      "gen_at_write": scenario_gen_at_write();
      "stale_move": scenario_stale_move();
      default:    check(1'b0, {"unknown scenario ", scenario});
    endcase

    lookups_settle();
    $display("%0d lookups, %0d hits, %0d checks, %0d errors", lookups_accepted, lookup_hits,
             checks, errors);
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
