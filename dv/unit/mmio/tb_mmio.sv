// =============================================================================
// tb_mmio.sv : register bus, mailboxes and read completions against a model
// =============================================================================

module tb_mmio;
  import hep_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NP_CREDITS = NP_REQ_MAX;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  logic                        req_valid;
  mem_req_t                    req;
  logic                        np_done;
  func_ctrl_t                  func_ctrl;
  logic         [NUM_FUNC-1:0] quiesce_ack;
  logic         [NUM_FUNC-1:0] reset_ack;
  logic                        eg_req_valid;
  egress_req_t                 eg_req;
  logic                        eg_req_ready;
  logic                        eg_data_valid;
  egress_data_t                eg_data;
  logic                        eg_data_ready;
  logic                        irq_valid;
  irq_event_t                  irq_event;
  logic                        irq_ready;
  reg_req_t                    bus_req;
  logic                        bus_valid     [NUM_REG_TARGETS];
  logic                        rsp_valid     [NUM_REG_TARGETS];
  reg_rsp_t                    rsp           [NUM_REG_TARGETS];
  logic                        rsp_valid_q   [NUM_REG_TARGETS];
  reg_rsp_t                    rsp_q         [NUM_REG_TARGETS];
  bit                          lite;

  hep_mmio dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tlprx_mmio_req_valid (req_valid),
    .tlprx_mmio_req       (req),
    .mmio_tlprx_np_done   (np_done),
    .cfg_func_ctrl        (func_ctrl),
    .mmio_cfg_quiesce_ack (quiesce_ack),
    .mmio_cfg_reset_ack   (reset_ack),
    .mmio_tlptx_req_valid (eg_req_valid),
    .mmio_tlptx_req       (eg_req),
    .tlptx_mmio_req_ready (eg_req_ready),
    .mmio_tlptx_data_valid(eg_data_valid),
    .mmio_tlptx_data      (eg_data),
    .tlptx_mmio_data_ready(eg_data_ready),
    .mmio_irq_event_valid (irq_valid),
    .mmio_irq_event       (irq_event),
    .irq_mmio_event_ready (irq_ready),
    .mmio_reg_req         (bus_req),
    .mmio_reg_req_valid   (bus_valid),
    .reg_mmio_rsp_valid   (rsp_valid),
    .reg_mmio_rsp         (rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  // ===========================================================================
  // Routing table and completion fields
  // ===========================================================================

  // Returns the target, or -1 for an offset that no register answers
  function automatic int expected_target(bit vf_bar, logic [19:0] offset);
    if (vf_bar) begin
      if (offset >= 'h2000) return -1;
      if (offset < 'h200) return REG_TGT_MMIO;
      if (offset < 'h400) return REG_TGT_FLOW;
      if (offset < 'h800) return REG_TGT_QMGR;
      if (offset < 'hA00) return REG_TGT_IRQ;
      if (offset >= 'h1000) return REG_TGT_IRQ;
      return -1;
    end
    if (offset < 'h10000) return REG_TGT_MMIO;
    if (offset < 'h20000) return REG_TGT_XLATE;
    if (offset < 'h30000) return REG_TGT_QMGR;
    if (offset < 'h40000) return REG_TGT_IRQ;
    if (offset < 'h50000) return REG_TGT_FLOW;
    if (offset < 'h70000) return REG_TGT_CLASSIFY;
    if (offset < 'h80000) return REG_TGT_ACL;
    if (offset < 'h90000) return REG_TGT_STATS;
    if (offset < 'h94000) return REG_TGT_CPL;
    if (offset < 'h98000) return REG_TGT_DMA_RX;
    if (offset < 'hA0000) return REG_TGT_DMA_TX;
    if (offset < 'hA8000) return REG_TGT_PORT0;
    if (offset < 'hB0000) return REG_TGT_PORT1;
    if (offset >= 'hF0000) return REG_TGT_IRQ;
    return -1;
  endfunction

  function automatic int lowest_set(logic [3:0] be);
    for (int i = 0; i < 4; i++) if (be[i]) return i;
    return 0;
  endfunction

  function automatic int highest_set(logic [3:0] be);
    for (int i = 3; i >= 0; i--) if (be[i]) return i;
    return 0;
  endfunction

  // ===========================================================================
  // Model of the unit's own registers
  // ===========================================================================

  class regs_model;
    logic [63:0] scratch;
    logic [63:0] message [  NUM_VF] [8];
    bit          pf_to_vf[  NUM_VF];
    bit          vf_to_pf[  NUM_VF];
    int          events  [NUM_FUNC];

    function new();
      reset_all();
      foreach (events[func]) events[func] = 0;
    endfunction

    function void reset_vf(int vf);
      for (int qword = 0; qword < 8; qword++) message[vf][qword] = 0;
      pf_to_vf[vf] = 0;
      vf_to_pf[vf] = 0;
    endfunction

    function void reset_all();
      scratch = 0;
      for (int vf = 0; vf < NUM_VF; vf++) reset_vf(vf);
    endfunction

    // Mailbox of an access: VF index and qword, or -1
    function automatic void mailbox(bit vf_bar, int func, logic [19:0] offset, output int vf,
                                    output int qword);
      vf    = -1;
      qword = offset[6:3];
      if (!vf_bar && offset >= 'h8000 && offset < 'hC000) begin
        int number;
        number = (offset - 'h8000) >> 7;
        if (number >= 1 && number <= NUM_VF) vf = number - 1;
      end
      if (vf_bar && offset >= 'h100 && offset < 'h180) vf = func - 1;
    endfunction

    function logic [63:0] read(bit vf_bar, int func, logic [19:0] offset);
      int vf;
      int qword;
      mailbox(vf_bar, func, offset, vf, qword);
      if (vf >= 0) begin
        if (qword < 8) return message[vf][qword];
        if (qword == 8) return {62'd0, vf_to_pf[vf], pf_to_vf[vf]};
        return 0;
      end
      if (vf_bar) return (offset[12:3] == 0) ? 64'(func) : 0;
      case (offset)
        'h00000: return 64'h4845_5001;
        'h00008: return 64'h0080_4003;
        'h00010: return scratch;
        'h00020: begin
          logic [63:0] pending;
          for (int i = 0; i < NUM_VF; i++) pending[i] = vf_to_pf[i];
          return pending;
        end
        default: return 0;
      endcase
    endfunction

    function void write(bit vf_bar, int func, logic [19:0] offset, logic [7:0] be,
                        logic [63:0] wdata);
      int          vf;
      int          qword;
      logic [63:0] mask;
      for (int lane = 0; lane < 8; lane++) mask[lane*8+:8] = {8{be[lane]}};
      mailbox(vf_bar, func, offset, vf, qword);
      if (vf >= 0) begin
        if (qword < 4 && !vf_bar || qword >= 4 && qword < 8 && vf_bar) begin
          message[vf][qword] = (message[vf][qword] & ~mask) | (wdata & mask);
        end
        if (qword == 8 && be[0]) begin
          if (!vf_bar) begin
            if (wdata[0] && !pf_to_vf[vf]) events[vf+1]++;
            if (wdata[0]) pf_to_vf[vf] = 1;
            if (wdata[1]) vf_to_pf[vf] = 0;
          end else begin
            if (wdata[1] && !vf_to_pf[vf]) events[0]++;
            if (wdata[1]) vf_to_pf[vf] = 1;
            if (wdata[0]) pf_to_vf[vf] = 0;
          end
        end
      end else if (!vf_bar && offset == 'h10) begin
        scratch = (scratch & ~mask) | (wdata & mask);
      end
    endfunction
  endclass

  regs_model model;

  // ===========================================================================
  // Request stream
  // ===========================================================================

  typedef struct {
    bit          write;
    int          func;
    bit          vf_bar;
    logic [19:0] offset;
    int          length;
    logic [7:0]  be;
    logic [63:0] wdata;
    logic [7:0]  tag;
    logic [15:0] requester_id;
    logic [2:0]  tc;
    logic [2:0]  attr;
    int          target;
    int          writes_before;
  } request_t;

  request_t           send_q          [              $];
  request_t           bus_write_q     [              $];
  request_t           bus_read_q      [              $];
  request_t           cpl_q           [              $];
  logic        [63:0] cpl_data_q      [              $];
  int                 writes_sent;
  int                 writes_seen;
  int                 credits_used;
  int                 ready_percent;
  int unsigned        completions;
  int unsigned        bus_accesses    [NUM_REG_TARGETS];
  int unsigned        stray_reads;
  int                 reads_pending   [       NUM_FUNC];
  bit                 function_blocked[       NUM_FUNC];

  function automatic request_t random_request(int func_max);
    request_t item;
    int       region;
    item.write  = $urandom_range(1);
    item.vf_bar = $urandom_range(2) == 0;
    item.func   = item.vf_bar ? $urandom_range(1, func_max) : 0;
    region      = $urandom_range(9);
    if (item.vf_bar) begin
      case (region)
        0, 1, 2: item.offset = 'h100 + ($urandom_range(0, 9) << 3);
        3:       item.offset = $urandom_range('h0, 'h20);
        default: item.offset = $urandom_range(0, 'h3FFF);
      endcase
    end else begin
      case (region)
        0, 1, 2: item.offset = 'h8000 + ($urandom_range(0, 66) << 7) + ($urandom_range(0, 9) << 3);
        3:       item.offset = $urandom_range(0, 5) << 3;
        4:       item.offset = 'h10;
        5, 6:    item.offset = lite ? $urandom_range('h70000, 'h7FFFF) : $urandom_range(0, 'hFFFFF);
        default: item.offset = $urandom_range(0, 'hFFFFF);
      endcase
    end
    item.offset[1:0] = 0;
    item.length      = $urandom_range(1, 2);
    if (item.length == 2) begin
      item.offset[2] = 0;
      item.be        = {4'($urandom_range(1, 15)), 4'($urandom_range(1, 15))};
    end else begin
      item.be = item.offset[2] ? {4'($urandom), 4'd0} : {4'd0, 4'($urandom)};
    end
    item.wdata        = {$urandom, $urandom};
    item.tag          = 8'($urandom);
    item.requester_id = 16'($urandom);
    item.tc           = 3'($urandom);
    item.attr         = 3'($urandom);
    item.target       = expected_target(item.vf_bar, item.offset);
    return item;
  endfunction

  // One request a cycle at most, reads within the non-posted credits
  always @(negedge clk) begin
    req_valid <= 1'b0;
    if (rst_n && send_q.size() > 0 && $urandom_range(
        4
      ) != 0 && (send_q[0].write || credits_used < NP_CREDITS)) begin
      request_t item;
      item = send_q.pop_front();
      req.write             <= item.write;
      req.func              <= FUNC_W'(item.func);
      req.vf_bar            <= item.vf_bar;
      req.offset            <= item.offset;
      req.length_dw         <= 2'(item.length);
      req.byte_enable       <= item.be;
      req.wdata             <= item.wdata;
      req.info.tag          <= item.tag;
      req.info.requester_id <= item.requester_id;
      req.info.tc           <= item.tc;
      req.info.attr         <= item.attr;
      req_valid             <= 1'b1;
      item.writes_before = writes_sent;
      if (item.write) begin
        if (item.target >= 0) begin
          bus_write_q.push_back(item);
          writes_sent++;
        end
      end else begin
        bus_read_q.push_back(item);
        cpl_q.push_back(item);
        credits_used++;
        reads_pending[item.func]++;
      end
    end
  end

  // ===========================================================================
  // Register targets
  // ===========================================================================

  // With +lite the ACL region answers in the cycle of the request, as in the
  // build without ACL
  function automatic logic [63:0] lite_data(reg_req_t request);
    return {request.offset, 5'd0, request.func, request.byte_enable, 24'h5A5A5A};
  endfunction

  always_comb begin
    for (int target = 0; target < NUM_REG_TARGETS; target++) begin
      rsp_valid[target] = rsp_valid_q[target];
      rsp[target]       = rsp_q[target];
    end
    if (lite) begin
      rsp_valid[REG_TGT_ACL] = bus_valid[REG_TGT_ACL] && !bus_req.write;
      rsp[REG_TGT_ACL].rdata = lite_data(bus_req);
    end
  end

  int          latency_max;
  int          answer_count[NUM_REG_TARGETS];
  bit          answer_due  [NUM_REG_TARGETS];
  logic [63:0] answer_data [NUM_REG_TARGETS];

  always @(negedge clk) begin
    for (int target = 0; target < NUM_REG_TARGETS; target++) begin
      rsp_valid_q[target] <= 1'b0;
      if (answer_due[target]) begin
        if (answer_count[target] == 0) begin
          rsp_valid_q[target] <= 1'b1;
          rsp_q[target].rdata <= answer_data[target];
          answer_due[target] = 0;
        end else begin
          answer_count[target]--;
        end
      end
    end
  end

  // Bus order: writes in arrival order, each read after the writes ahead of it
  always @(posedge clk) begin
    if (rst_n) begin
      int selected;
      int count;
      count    = 0;
      selected = -1;
      for (int target = 0; target < NUM_REG_TARGETS; target++) begin
        if (bus_valid[target]) begin
          count++;
          selected = target;
        end
      end
      check(count <= 1, "request to more than one target");
      if (selected >= 0) begin
        bus_accesses[selected]++;
        if (bus_req.write) begin
          request_t item;
          if (bus_write_q.size() == 0) begin
            check(0, "write on the bus that was never sent");
          end else begin
            item = bus_write_q.pop_front();
            check(
              selected == item.target && bus_req.func == FUNC_W'(item.func) &&
                  bus_req.vf_bar == item.vf_bar && bus_req.offset == {item.offset[19:3], 3'd0} &&
                  bus_req.byte_enable == item.be && bus_req.wdata == item.wdata,
              $sformatf(
              "write to %h of func %0d, bus shows target %0d offset %h",
              item.offset,
              item.func,
              selected,
              bus_req.offset
              ));
            writes_seen++;
            if (selected == REG_TGT_MMIO) begin
              model.write(item.vf_bar, item.func, {item.offset[19:3], 3'd0}, item.be, item.wdata);
            end
          end
        end else begin
          request_t item;
          if (bus_read_q.size() == 0) begin
            check(0, "read on the bus that was never sent");
          end else begin
            item = bus_read_q.pop_front();
            check(
              selected == ((item.target < 0) ? REG_TGT_MMIO : item.target) &&
                  bus_req.func == FUNC_W'(item.func) && bus_req.vf_bar == item.vf_bar &&
                  bus_req.offset == {item.offset[19:3], 3'd0} && bus_req.byte_enable == item.be,
              $sformatf("read of %h func %0d on target %0d", item.offset, item.func, selected));
            check(writes_seen >= item.writes_before, "read passed an earlier write");
            if (selected == REG_TGT_MMIO) begin
              cpl_data_q.push_back((item.target < 0) ? 64'd0 : model.read(
                                   item.vf_bar, item.func, {item.offset[19:3], 3'd0}));
            end else if (lite && selected == REG_TGT_ACL) begin
              cpl_data_q.push_back(lite_data(bus_req));
            end else begin
              answer_due[selected]   = 1;
              answer_count[selected] = $urandom_range(latency_max);
              answer_data[selected]  = {$urandom, $urandom};
              cpl_data_q.push_back(answer_data[selected]);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Completions and interrupt events
  // ===========================================================================

  bit                 pending_data;
  request_t           data_expect;
  logic        [63:0] data_value;
  int unsigned        delivered    [NUM_FUNC];
  longint             last_event   [NUM_FUNC];
  longint             last_delivery[NUM_FUNC];
  int                 events_seen  [NUM_FUNC];

  always @(negedge clk) begin
    eg_req_ready  <= ($urandom_range(99) < ready_percent);
    eg_data_ready <= ($urandom_range(99) < ready_percent);
    irq_ready     <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n) monitor();
  end

  task automatic monitor();
    if (np_done) credits_used--;
    if (eg_req_valid && eg_req_ready) begin
      request_t       item;
      int             low;
      int             bytes;
      logic     [3:0] first_be;
      if (cpl_q.size() == 0 || cpl_data_q.size() == 0) begin
        check(0, "completion without a read");
      end else begin
        item       = cpl_q.pop_front();
        data_value = cpl_data_q.pop_front();
        completions++;
        reads_pending[item.func]--;
        first_be = item.offset[2] ? item.be[7:4] : item.be[3:0];
        low      = lowest_set(first_be);
        if (item.length == 1) begin
          bytes = (first_be == 0) ? 1 : highest_set(first_be) - low + 1;
        end else begin
          bytes = 8 - low - (3 - highest_set(item.be[7:4]));
        end
        check(
          eg_req.kind == EG_CPL_D && eg_req.func == FUNC_W'(item.func) &&
              eg_req.tag == item.tag && eg_req.cpl_requester_id == item.requester_id &&
              eg_req.cpl_tc == item.tc && eg_req.cpl_attr == item.attr &&
              eg_req.cpl_status == CPL_SC,
          "completion routing fields");
        check(
          eg_req.byte_count == 13'(4 * item.length) && eg_req.cpl_byte_count == 12'(bytes) &&
              eg_req.cpl_lower_addr == {item.offset[6:2], 2'(low)},
          $sformatf(
          "byte count %0d/%0d lower address %h for be %h length %0d offset %h",
          eg_req.byte_count,
          eg_req.cpl_byte_count,
          eg_req.cpl_lower_addr,
          item.be,
          item.length,
          item.offset
          ));
        check(!pending_data, "CplD before the data of the last one");
        pending_data = 1;
        data_expect  = item;
        if (item.length == 1 && item.offset[2]) data_value = {32'd0, data_value[63:32]};
        if (item.length == 1) data_value[63:32] = 0;
      end
    end
    if (eg_data_valid && eg_data_ready) begin
      check(pending_data && eg_data.last, "data beat without CplD");
      check(eg_data.data[63:0] === data_value, $sformatf(
            "read %h of func %0d: %h, expected %h",
            data_expect.offset,
            data_expect.func,
            eg_data.data[63:0],
            data_value
            ));
      pending_data = 0;
    end
    // Mailbox events: never more deliveries than events, and one after the last
    for (int func = 0; func < NUM_FUNC; func++) begin
      if (model.events[func] != events_seen[func]) begin
        events_seen[func] = model.events[func];
        last_event[func]  = cycle;
      end
    end
    if (irq_valid && irq_ready) begin
      int func;
      func = irq_event.func;
      check(func < NUM_FUNC && irq_event.vector == ((func == 0) ? 1 : 0), $sformatf(
            "event func %0d vector %0d", func, irq_event.vector));
      if (func < NUM_FUNC) begin
        delivered[func]++;
        last_delivery[func] = cycle;
        check(
          delivered[func] <= model.events[func], $sformatf(
          "func %0d: %0d events delivered, %0d raised", func, delivered[func], model.events[func]));
      end
    end
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (send_q.size() == 0 && cpl_q.size() == 0 && !pending_data && !irq_valid) quiet++;
      else quiet = 0;
    end
    check_events();
  endtask

  // Every event raised before a quiet period has been delivered since
  task automatic check_events();
    for (int func = 0; func < NUM_FUNC; func++) begin
      check(last_event[func] < last_delivery[func] || last_event[func] < 0, $sformatf(
            "func %0d: event at %0d never delivered", func, last_event[func]));
    end
  endtask

  // ===========================================================================
  // Function resets
  // ===========================================================================

  task automatic function_reset(int func);
    logic [NUM_FUNC-1:0] selected;
    int                  guard;
    selected = (func == 0) ? '1 : (NUM_FUNC'(1) << func);
    @(negedge clk);
    func_ctrl.quiesce_req = selected;
    guard                 = 0;
    while ((quiesce_ack & selected) != selected && guard < 2000) begin
      @(posedge clk);
      // Sampled before the edge: every read of the function has left
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (selected[f] && quiesce_ack[f]) begin
          check(reads_pending[f] == 0, $sformatf("func %0d acknowledged with reads open", f));
        end
      end
      guard++;
    end
    check(guard < 2000, "quiesce never acknowledged");
    @(negedge clk);
    func_ctrl.quiesced = selected;
    repeat ($urandom_range(1, 20)) @(negedge clk);
    func_ctrl.reset_req = selected;
    guard               = 0;
    while ((reset_ack & selected) != selected && guard < 2048) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 2048, "reset never acknowledged");
    if (func == 0) begin
      model.reset_all();
    end else begin
      model.reset_vf(func - 1);
    end
    @(negedge clk);
    func_ctrl.quiesce_req = '0;
    func_ctrl.quiesced    = '0;
    func_ctrl.reset_req   = '0;
    // Events still queued for the function may be dropped by the reset
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (selected[f]) last_event[f] = -1;
    end
    repeat (3) @(negedge clk);
    check((quiesce_ack & selected) == 0 && (reset_ack & selected) == 0, "acks held after release");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic random_traffic(int count, int func_max, int avoid);
    for (int i = 0; i < count; i++) begin
      request_t item;
      item = random_request(func_max);
      // No access of a function under reset, and no PF access to its mailbox
      if (avoid > 0 && (item.func == avoid ||
                        (!item.vf_bar && item.offset >= 'h8000 + avoid * 128 &&
                         item.offset < 'h8000 + avoid * 128 + 128)))
        continue;
      send_q.push_back(item);
    end
  endtask

  task automatic test_random();
    for (int round = 0; round < 20; round++) begin
      random_traffic(400, NUM_VF, 0);
      drain();
    end
  endtask

  task automatic test_mailbox();
    // Messages both ways and pending bits, then resets in the middle of traffic
    for (int round = 0; round < 30; round++) begin
      for (int i = 0; i < 100; i++) begin
        request_t item;
        int       vf;
        vf   = $urandom_range(1, 8);
        item = random_request(8);
        if ($urandom_range(1)) begin
          item.vf_bar = 1;
          item.func   = vf;
          item.offset = 'h100 + ($urandom_range(0, 8) << 3);
        end else begin
          item.vf_bar = 0;
          item.func   = 0;
          item.offset = 'h8000 + vf * 128 + ($urandom_range(0, 8) << 3);
          if ($urandom_range(3) == 0) item.offset = 'h20;
        end
        item.length = 2;
        item.be = $urandom_range(2) == 0 ?
          8'hFF : {4'($urandom_range(1, 15)), 4'($urandom_range(1, 15))};
        if (item.offset[6:3] == 8) item.wdata[1:0] = 2'($urandom);
        item.target = expected_target(item.vf_bar, item.offset);
        send_q.push_back(item);
      end
      if (round % 3 == 2) begin
        int vf;
        vf = $urandom_range(1, 8);
        drain();
        // Reads of the VF in flight race its quiesce request
        for (int i = 0; i < 6; i++) begin
          request_t item;
          item        = random_request(8);
          item.write  = 0;
          item.vf_bar = 1;
          item.func   = vf;
          item.offset = 'h100 + ($urandom_range(0, 8) << 3);
          item.length = 2;
          item.be     = 8'hFF;
          item.target = expected_target(item.vf_bar, item.offset);
          send_q.push_back(item);
        end
        random_traffic(20, 8, vf);
        wait (send_q.size() == 0);
        function_reset(vf);
      end
      drain();
      // Read back every mailbox and the pending bits
      for (int vf = 1; vf <= 8; vf++) begin
        for (int qword = 0; qword <= 8; qword++) begin
          request_t item;
          item        = random_request(8);
          item.write  = 0;
          item.vf_bar = 0;
          item.func   = 0;
          item.offset = 'h8000 + vf * 128 + qword * 8;
          item.length = 2;
          item.be     = 8'hFF;
          item.target = expected_target(item.vf_bar, item.offset);
          send_q.push_back(item);
        end
      end
      drain();
    end
    random_traffic(300, NUM_VF, 0);
    drain();
    function_reset(0);
    random_traffic(300, NUM_VF, 0);
    drain();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    errors        = 0;
    checks        = 0;
    cycle         = 0;
    completions   = 0;
    credits_used  = 0;
    writes_sent   = 0;
    writes_seen   = 0;
    pending_data  = 0;
    ready_percent = 70;
    latency_max   = REG_READ_MAX_CYCLES - 1;
    model         = new();
    foreach (reads_pending[func]) begin
      reads_pending[func] = 0;
      delivered[func]     = 0;
      last_event[func]    = -1;
      last_delivery[func] = -1;
      events_seen[func]   = 0;
    end
    foreach (answer_due[target]) begin
      answer_due[target]   = 0;
      answer_count[target] = 0;
      bus_accesses[target] = 0;
      rsp_valid_q[target]  = 1'b0;
      rsp_q[target]        = '0;
    end
    if (!$value$plusargs("test=%s", test)) test = "random";
    if ($test$plusargs("slow")) ready_percent = 25;
    lite      = $test$plusargs("lite");

    rst_n     = 1'b0;
    req_valid = 1'b0;
    req       = '0;
    func_ctrl = '0;
    irq_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test)
      "random":  test_random();
      "mailbox": test_mailbox();
      default:   check(0, $sformatf("unknown test %s", test));
    endcase
    drain();
    repeat (200) @(posedge clk);

    check_events();
    for (int target = 1; target < NUM_REG_TARGETS; target++) begin
      if (test == "random") begin
        check(bus_accesses[target] > 0, $sformatf("target %0d never reached", target));
      end
    end
    $display("%0d checks, %0d completions, %0d events to the PF", checks, completions,
             delivered[0]);
    if (errors == 0 && checks > 0 && completions > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
