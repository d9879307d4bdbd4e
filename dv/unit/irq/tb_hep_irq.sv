// =============================================================================
// tb_hep_irq.sv : MSI-X messages, masking, moderation and fault queue
// =============================================================================

module tb_hep_irq #(
  parameter int VFS = hep_pkg::NUM_VF
);
  import hep_pkg::*;
  import hep_irq_pkg::MOD_TICK_CYCLES;

  // ===========================================================================
  // Clock, reset, design
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int TEST_VFS = 4;

  logic                        clk = 1'b0;
  logic                        rst_n;
  func_ctrl_t                  cfg_func_ctrl;
  logic         [NUM_FUNC-1:0] quiesce_ack;
  logic         [NUM_FUNC-1:0] reset_ack;
  logic                        req_valid;
  egress_req_t                 req;
  logic                        req_ready;
  logic                        data_valid;
  egress_data_t                data;
  logic                        data_ready;
  logic                        fault_valid;
  fault_rec_t                  fault;
  logic                        fault_ready;
  logic                        qmgr_valid;
  irq_event_t                  qmgr_event;
  logic                        qmgr_ready;
  logic                        mmio_valid;
  irq_event_t                  mmio_event;
  logic                        mmio_ready;
  reg_req_t                    reg_req;
  logic                        reg_req_valid;
  logic                        reg_rsp_valid;
  reg_rsp_t                    reg_rsp;

  always #2 clk = ~clk;

  hep_irq #(
    .VFS(VFS)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_func_ctrl        (cfg_func_ctrl),
    .irq_cfg_quiesce_ack  (quiesce_ack),
    .irq_cfg_reset_ack    (reset_ack),
    .irq_tlptx_req_valid  (req_valid),
    .irq_tlptx_req        (req),
    .tlptx_irq_req_ready  (req_ready),
    .irq_tlptx_data_valid (data_valid),
    .irq_tlptx_data       (data),
    .tlptx_irq_data_ready (data_ready),
    .xlate_irq_fault_valid(fault_valid),
    .xlate_irq_fault      (fault),
    .irq_xlate_fault_ready(fault_ready),
    .qmgr_irq_event_valid (qmgr_valid),
    .qmgr_irq_event       (qmgr_event),
    .irq_qmgr_event_ready (qmgr_ready),
    .mmio_irq_event_valid (mmio_valid),
    .mmio_irq_event       (mmio_event),
    .irq_mmio_event_ready (mmio_ready),
    .mmio_reg_req         (reg_req),
    .mmio_reg_req_valid   (reg_req_valid),
    .reg_mmio_rsp_valid   (reg_rsp_valid),
    .reg_mmio_rsp         (reg_rsp)
  );

  // ===========================================================================
  // Model
  // ===========================================================================

  typedef struct {
    logic [FUNC_W-1:0] func;
    logic [63:0]       addr;
    logic [31:0]       data;
  } message_t;

  logic   [63:0] entry_addr             [NUM_FUNC][PF_VECTORS];
  logic   [31:0] entry_data             [NUM_FUNC][PF_VECTORS];
  bit            entry_mask             [NUM_FUNC][PF_VECTORS];
  int            expected_messages      [string];
  int            seen_messages          [string];
  int            errors;
  int            checks;
  int            ready_pct;
  int            faults;
  int            fq_log;
  logic   [63:0] fq_base;
  int            fq_expected_index;
  int            fq_written;
  int            fq_dropped_expected;
  int            consume_every;
  int            fault_number;
  int            last_fault_number = -1;
  int            min_dropped;
  string         scenario;
  logic   [63:0] value_scratch;
  longint        cycle;
  bit            egress_hold;
  int            fault_serial;
  longint        message_times          [string]  [         $];

  function automatic string message_key(logic [FUNC_W-1:0] func, logic [63:0] addr,
                                        logic [31:0] value);
    return $sformatf("%0d:%0h:%0h", func, addr, value);
  endfunction

  // ===========================================================================
  // Egress sink: decodes every write and its payload
  // ===========================================================================

  egress_req_t accepted_q[$];

  always @(posedge clk) begin
    cycle++;
    if (rst_n && req_valid && req_ready) begin
      accepted_q.push_back(req);
      if (req.byte_count == 13'd4) begin
        message_times[message_key(req.func, req.addr, 32'h0)].push_back(cycle);
      end
      if (req.kind != EG_MEM_WR) begin
        $error("irq issued a TLP that is not a memory write");
        errors++;
      end
    end
    if (rst_n && data_valid && data_ready) begin
      egress_req_t head;
      if (accepted_q.size() == 0) begin
        $error("payload without a request");
        errors++;
      end else begin
        head = accepted_q.pop_front();
        checks++;
        if (!data.last) begin
          $error("single-beat payload without last");
          errors++;
        end
        if (head.byte_count == 13'd4) begin
          seen_messages[message_key(head.func, head.addr, data.data[31:0])]++;
        end else if (head.byte_count == 13'd16) begin
          logic [63:0] expected_addr;
          expected_addr = fq_base + 64'(fq_expected_index * 16);
          if (head.func != '0 || head.addr != expected_addr) begin
            $error("fault record %0d at %0h from function %0d, expected %0h", fq_written,
                   head.addr, head.func, expected_addr);
            errors++;
          end
          // Record n carries IOVA n * 4 KB and function n % 3 + 1. Dropped
          // records leave gaps, so n only has to increase.
          fault_number = int'(data.data[63:12]);
          if (data.data[11:0] != '0 || fault_number <= last_fault_number
              || data.data[95:88] != 8'h01 || data.data[74:72] != 3'(XL_PERMISSION)
              || data.data[80] != 1'b1 || data.data[70:64] != 7'((fault_number % 3) + 1)) begin
            $error("fault record %0d payload %0h", fq_written, data.data[127:0]);
            errors++;
          end
          last_fault_number = fault_number;
          fq_written++;
          fq_expected_index = (fq_expected_index + 1) % (1 << fq_log);
        end else begin
          $error("unexpected byte count %0d", head.byte_count);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    req_ready  <= !egress_hold && ($urandom_range(0, 99) < ready_pct);
    data_ready <= $urandom_range(0, 99) < ready_pct;
  end

  // ===========================================================================
  // Bus Master Enable at egress
  // ===========================================================================
  // A request first presented in cycle t needs the function's Bus Master
  // Enable set in cycle t - MASTER_CYCLES. A request presented earlier may
  // stay until egress takes it.

  localparam int MASTER_CYCLES = 2;

  logic [NUM_FUNC-1:0] master_history[MASTER_CYCLES];
  logic                request_held;
  int                  master_violations;

  always @(posedge clk) begin
    if (rst_n && req_valid && !request_held && !master_history[MASTER_CYCLES-1][req.func]) begin
      $error("request of function %0d first presented %0d or more cycles after its Bus Master Enable fell",
             req.func, MASTER_CYCLES);
      errors++;
      master_violations++;
    end
    request_held = req_valid && !req_ready;
    for (int n = MASTER_CYCLES - 1; n > 0; n--) master_history[n] = master_history[n-1];
    master_history[0] = cfg_func_ctrl.bus_master;
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_write(logic [FUNC_W-1:0] func, logic vf_bar, logic [19:0] offset,
                           logic [63:0] value, logic [7:0] byte_enable = '1);
    @(posedge clk);
    #1;
    reg_req             = '0;
    reg_req.write       = 1'b1;
    reg_req.func        = func;
    reg_req.vf_bar      = vf_bar;
    reg_req.offset      = offset;
    reg_req.byte_enable = byte_enable;
    reg_req.wdata       = value;
    reg_req_valid       = 1'b1;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
  endtask

  task automatic reg_read(logic [FUNC_W-1:0] func, logic vf_bar, logic [19:0] offset,
                          output logic [63:0] value);
    int wait_cycles;
    @(posedge clk);
    #1;
    reg_req        = '0;
    reg_req.func   = func;
    reg_req.vf_bar = vf_bar;
    reg_req.offset = offset;
    reg_req_valid  = 1'b1;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    wait_cycles   = 0;
    while (!reg_rsp_valid) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > REG_READ_MAX_CYCLES) begin
        $error("register read at %0h not answered", offset);
        errors++;
        break;
      end
    end
    value = reg_rsp.rdata;
  endtask

  function automatic logic [19:0] table_offset(int func, int vector);
    return func == 0 ? PF_MSIX_TABLE + 20'(vector * 16) : 20'(VF_MSIX_TABLE) + 20'(vector * 16);
  endfunction

  task automatic program_entry(int func, int vector, bit masked);
    logic [63:0] addr;
    logic [31:0] value;
    addr  = {32'hFEE0_0000 + 32'(func), 20'(vector), 12'h0};
    value = 32'h1000_0000 | (func << 8) | vector;
    // Address as two dwords, data and mask as two dwords
    reg_write(7'(func), func != 0, table_offset(func, vector), {32'b0, addr[31:0]}, 8'h0F);
    reg_write(7'(func), func != 0, table_offset(func, vector), {addr[63:32], 32'b0}, 8'hF0);
    reg_write(7'(func), func != 0, table_offset(func, vector) + 20'h8, {31'b0, masked, value},
              8'hFF);
    entry_addr[func][vector] = addr;
    entry_data[func][vector] = value;
    entry_mask[func][vector] = masked;
  endtask

  // Holds the event until the unit takes it and returns the cycle it was taken
  task automatic raise_frames(int func, int vector, bit from_mailbox, int frames,
                              output longint taken);
    bit accepted;
    @(posedge clk);
    #1;
    if (from_mailbox) begin
      mmio_valid        = 1'b1;
      mmio_event.func   = 7'(func);
      mmio_event.vector = 5'(vector);
      mmio_event.frames = 4'(frames);
    end else begin
      qmgr_valid        = 1'b1;
      qmgr_event.func   = 7'(func);
      qmgr_event.vector = 5'(vector);
      qmgr_event.frames = 4'(frames);
    end
    accepted = 1'b0;
    while (!accepted) begin
      @(negedge clk);
      accepted = from_mailbox ? mmio_ready : qmgr_ready;
      @(posedge clk);
      #1;
    end
    taken      = cycle;
    mmio_valid = 1'b0;
    qmgr_valid = 1'b0;
  endtask

  task automatic raise(int func, int vector, bit from_mailbox);
    longint taken;
    raise_frames(func, vector, from_mailbox, 1, taken);
  endtask

  // ===========================================================================
  // Moderation helpers
  // ===========================================================================

  localparam int TICK = MOD_TICK_CYCLES;
  localparam int CLOSE_SLACK = 32;
  localparam int MESSAGE_SLACK = 16;

  function automatic logic [19:0] moderation_offset(int func, int vector);
    return func == 0 ? PF_IRQ_MOD_BASE + 20'(vector * 8) : 20'(VF_IRQ_MOD_BASE) + 20'(vector * 8);
  endfunction

  task automatic set_moderation(int func, int vector, int interval, int threshold);
    reg_write(7'(func), func != 0, moderation_offset(func, vector),
              64'(interval) | (64'(threshold) << 16));
  endtask

  function automatic string vector_key(int func, int vector);
    return message_key(7'(func), entry_addr[func][vector], 32'h0);
  endfunction

  function automatic int message_count(int func, int vector);
    string key;
    key = vector_key(func, vector);
    return message_times.exists(key) ? message_times[key].size() : 0;
  endfunction

  function automatic longint message_time(int func, int vector, int n);
    return message_times[vector_key(func, vector)][n];
  endfunction

  task automatic check(bit condition, string text);
    checks++;
    if (!condition) begin
      $error("%s", text);
      errors++;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Message of a window opened at cycle opened with interval I, n-th message
  task automatic check_window(int func, int vector, int n, longint opened, int interval);
    longint sent;
    check(message_count(func, vector) > n, $sformatf(
          "%0d/%0d: message %0d of a window opened at %0d not sent", func, vector, n, opened));
    if (message_count(func, vector) > n) begin
      sent = message_time(func, vector, n);
      check(
        sent >= opened + longint'(interval * TICK)
            && sent <= opened + longint'((interval + 1) * TICK + CLOSE_SLACK + MESSAGE_SLACK),
        $sformatf(
        "%0d/%0d: window opened at %0d with interval %0d sent at %0d",
        func,
        vector,
        opened,
        interval,
        sent
        ));
    end
  endtask

  task automatic function_reset(int func);
    cfg_func_ctrl.quiesce_req[func] = 1'b1;
    wait_cycles(20);
    check(quiesce_ack[func], $sformatf("no quiesce ack for function %0d", func));
    cfg_func_ctrl.reset_req[func] = 1'b1;
    wait_cycles(5);
    cfg_func_ctrl.quiesce_req[func] = 1'b0;
    cfg_func_ctrl.reset_req[func]   = 1'b0;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Table dword writes
  // ===========================================================================

  // One dword written into a fresh entry reads back, and the other dwords keep
  // their reset values (address and data 0, vector masked)
  task automatic scenario_table_dwords();
    logic [63:0] low;
    logic [63:0] high;
    logic [31:0] expected[4];
    int          func;
    int          vector;
    for (int dword = 0; dword < 4; dword++) begin
      for (int entry = 0; entry < 2; entry++) begin
        func   = entry == 0 ? 0 : 1 + dword;
        vector = entry == 0 ? 8 + dword : 1 + dword;
        expected = '{32'h0, 32'h0, 32'h0, 32'h1};
        expected[dword] = dword == 3 ? 32'h0 : 32'hA5C0_0000 | (dword << 8) | vector;
        reg_write(7'(func), func != 0, table_offset(func, vector) + 20'(dword / 2 * 8),
                  dword % 2 == 0 ? {32'b0, expected[dword]} : {expected[dword], 32'b0},
                  dword % 2 == 0 ? 8'h0F : 8'hF0);
        reg_read(7'(func), func != 0, table_offset(func, vector), low);
        reg_read(7'(func), func != 0, table_offset(func, vector) + 20'h8, high);
        check({high, low} == {expected[3], expected[2], expected[1], expected[0]},
              $sformatf("function %0d vector %0d after a write of dword %0d reads %h_%h, expected %h_%h_%h_%h",
                        func, vector, dword, high, low, expected[3], expected[2], expected[1],
                        expected[0]));
      end
    end
  endtask

  // ===========================================================================
  // Moderation scenarios
  // ===========================================================================

  // One event per window: sent within its interval, never earlier
  task automatic scenario_mod_lone();
    int     intervals[3] = '{1, 6, 23};
    longint opened;
    program_entry(1, 2, 1'b0);
    program_entry(0, 7, 1'b0);
    cfg_func_ctrl.msix_enable = '1;
    foreach (intervals[i]) begin
      set_moderation(1, 2, intervals[i], 0);
      set_moderation(0, 7, intervals[i] + 1, 200);
      raise_frames(1, 2, 1'b0, 1, opened);
      check_window_later(1, 2, i, opened, intervals[i]);
      raise_frames(0, 7, 1'b1, 3, opened);
      check_window_later(0, 7, i, opened, intervals[i] + 1);
    end
    check(message_count(1, 2) == 3 && message_count(0, 7) == 3, "lone events sent more than once");
  endtask

  task automatic check_window_later(int func, int vector, int n, longint opened, int interval);
    wait_cycles((interval + 1) * TICK + CLOSE_SLACK + MESSAGE_SLACK + 20);
    check_window(func, vector, n, opened, interval);
  endtask

  // Continuous events: messages at least one interval apart, none missing
  task automatic scenario_mod_rate();
    int     interval = 4;
    longint first;
    longint last;
    longint start;
    int     count;
    program_entry(2, 1, 1'b0);
    program_entry(2, 5, 1'b0);
    cfg_func_ctrl.msix_enable = '1;
    set_moderation(2, 1, interval, 0);
    start = cycle;
    for (int n = 0; n < 1500; n++) begin
      longint taken;
      raise_frames(2, 1, n % 2, 8, taken);
      if (n == 0) first = taken;
      last = taken;
      // Vector 5 is not moderated and sends every event
      if (n % 100 == 0) begin
        raise(2, 5, 1'b0);
        wait_cycles(12);
      end
      wait_cycles($urandom_range(5, 40));
    end
    wait_cycles((interval + 1) * TICK + CLOSE_SLACK + MESSAGE_SLACK);
    count = message_count(2, 1);
    check(count >= 2, "continuous events gave fewer than two messages");
    check_window(2, 1, 0, first, interval);
    for (int n = 1; n < count; n++) begin
      check(message_time(2, 1, n) - message_time(2, 1, n - 1) >= longint'(interval * TICK),
            $sformatf(
            "messages %0d and %0d only %0d cycles apart",
            n - 1,
            n,
            message_time(
              2, 1, n
            ) - message_time(
              2, 1, n - 1
            )
            ));
    end
    // The events span the run, so windows follow one another closely
    check(count >= int'((last - first) / ((interval + 1) * TICK + CLOSE_SLACK + MESSAGE_SLACK)),
          $sformatf("only %0d messages over %0d cycles", count, last - first));
    check(message_time(2, 1, count - 1) >= last, "last event not covered by a later message");
    check(message_count(2, 5) == 15, $sformatf(
          "unmoderated vector sent %0d of 15 messages", message_count(2, 5)));
    $display("irq: %0d moderated messages over %0d cycles", count, cycle - start);
  endtask

  // The threshold closes the window long before its interval
  task automatic scenario_mod_threshold();
    longint taken;
    program_entry(0, 4, 1'b0);
    program_entry(3, 6, 1'b0);
    cfg_func_ctrl.msix_enable = '1;
    set_moderation(0, 4, 60, 6);
    set_moderation(3, 6, 60, 1);
    raise_frames(0, 4, 1'b0, 2, taken);
    wait_cycles(100);
    raise_frames(0, 4, 1'b0, 2, taken);
    wait_cycles(100);
    raise_frames(0, 4, 1'b1, 1, taken);
    wait_cycles(300);
    check(message_count(0, 4) == 0, "message sent below the threshold");
    raise_frames(0, 4, 1'b0, 3, taken);
    wait_cycles(MESSAGE_SLACK + 4);
    check(message_count(0, 4) == 1, "threshold reached without a message");
    if (message_count(0, 4) == 1) begin
      check(message_time(0, 4, 0) <= taken + MESSAGE_SLACK, $sformatf(
            "threshold message at %0d, event at %0d", message_time(0, 4, 0), taken));
    end

    // A window that closes by threshold leaves nothing open behind it
    wait_cycles(61 * TICK + CLOSE_SLACK + MESSAGE_SLACK);
    check(message_count(0, 4) == 1, "second message after a threshold close");

    // The count saturates instead of wrapping, and threshold 1 sends at once
    set_moderation(0, 4, 5, 255);
    for (int n = 0; n < 40; n++) raise_frames(0, 4, 1'b0, 8, taken);
    wait_cycles(MESSAGE_SLACK + 4);
    check(message_count(0, 4) == 2, "count of 320 frames did not reach threshold 255");
    raise_frames(3, 6, 1'b0, 1, taken);
    wait_cycles(MESSAGE_SLACK + 4);
    check(message_count(3, 6) == 1 && message_time(3, 6, 0) <= taken + MESSAGE_SLACK,
          "threshold 1 did not send at once");

    // The 8 events after the close opened a window that ends at its interval
    wait_cycles(7 * TICK);
    check(message_count(0, 4) == 3, "events after a threshold close were not sent");

    // A lone event below the threshold still goes out at its interval
    set_moderation(0, 4, 3, 6);
    raise_frames(0, 4, 1'b0, 2, taken);
    check_window_later(0, 4, 3, taken, 3);
  endtask

  // Mask, events, unmask: exactly one message and the PBA bit follows
  task automatic scenario_mod_mask();
    logic   [63:0] value;
    longint        taken;
    longint        unmasked;
    program_entry(2, 3, 1'b1);
    program_entry(2, 4, 1'b0);
    program_entry(2, 6, 1'b0);
    cfg_func_ctrl.msix_enable = '1;
    set_moderation(2, 3, 10, 0);
    set_moderation(2, 4, 10, 0);
    set_moderation(2, 6, 10, 0);

    // Vector mask: the first event sets the pending bit at once
    raise_frames(2, 3, 1'b0, 1, taken);
    wait_cycles(8);
    reg_read(2, 1'b1, 20'(VF_MSIX_PBA), value);
    check(value == 64'h8, $sformatf("PBA %0h after an event on masked vector 3", value));
    for (int n = 0; n < 5; n++) begin
      raise_frames(2, 3, n % 2, 2, taken);
      wait_cycles(50);
    end
    wait_cycles(12 * TICK);
    check(message_count(2, 3) == 0, "message sent while the vector was masked");
    reg_write(2, 1'b1, table_offset(2, 3) + 20'h8, {32'b0, entry_data[2][3]}, 8'hF0);
    unmasked = cycle;
    wait_cycles(MESSAGE_SLACK + 4);
    check(message_count(2, 3) == 1, $sformatf("unmask sent %0d messages", message_count(2, 3)));
    reg_read(2, 1'b1, 20'(VF_MSIX_PBA), value);
    check(value == 0, $sformatf("PBA %0h after unmask", value));
    wait_cycles(22 * TICK);
    check(message_count(2, 3) == 1, "more than one message after unmask");

    // Function mask holds the same way
    cfg_func_ctrl.msix_mask[2] = 1'b1;
    for (int n = 0; n < 3; n++) raise_frames(2, 4, 1'b0, 1, taken);
    wait_cycles(8);
    reg_read(2, 1'b1, 20'(VF_MSIX_PBA), value);
    check(value == 64'h10, $sformatf("PBA %0h under the function mask", value));
    wait_cycles(12 * TICK);
    check(message_count(2, 4) == 0, "message sent under the function mask");
    cfg_func_ctrl.msix_mask[2] = 1'b0;
    wait_cycles(MESSAGE_SLACK + 4);
    check(message_count(2, 4) == 1, "function unmask did not send one message");
    wait_cycles(22 * TICK);
    check(message_count(2, 4) == 1, "more than one message after the function unmask");

    // A window open when the vector is masked closes into the PBA
    raise_frames(2, 6, 1'b0, 1, taken);
    reg_write(2, 1'b1, table_offset(2, 6) + 20'h8, {32'h1, entry_data[2][6]}, 8'hF0);
    wait_cycles(11 * TICK + CLOSE_SLACK);
    check(message_count(2, 6) == 0, "message of a masked vector");
    reg_read(2, 1'b1, 20'(VF_MSIX_PBA), value);
    check(value == 64'h40, $sformatf("PBA %0h after a window closed while masked", value));
    reg_write(2, 1'b1, table_offset(2, 6) + 20'h8, {32'h0, entry_data[2][6]}, 8'hF0);
    wait_cycles(MESSAGE_SLACK + 4);
    check(message_count(2, 6) == 1, "unmask after the window closed did not send");
  endtask

  // A VF reset clears only its own moderation
  task automatic scenario_mod_flr();
    logic   [63:0] value;
    longint        taken_one;
    longint        taken_two;
    program_entry(1, 3, 1'b0);
    program_entry(2, 3, 1'b0);
    program_entry(0, 9, 1'b0);
    cfg_func_ctrl.msix_enable = '1;
    set_moderation(1, 3, 8, 0);
    set_moderation(2, 3, 8, 0);
    set_moderation(0, 9, 8, 40);
    set_moderation(1, 7, 1023, 255);

    // Registers read back their fields only
    reg_write(2, 1'b1, moderation_offset(2, 5), 64'hFFFF_FFFF_FFFF_FFFF);
    reg_read(2, 1'b1, moderation_offset(2, 5), value);
    check(value == 64'h00FF_03FF, $sformatf("VF 2 IRQ_MOD 5 reads %0h", value));
    reg_read(1, 1'b1, moderation_offset(1, 7), value);
    check(value == 64'h00FF_03FF, $sformatf("VF 1 IRQ_MOD 7 reads %0h", value));

    raise_frames(1, 3, 1'b0, 1, taken_one);
    raise_frames(2, 3, 1'b0, 1, taken_two);
    wait_cycles(3 * TICK);
    function_reset(1);
    for (int v = 0; v < VF_VECTORS; v++) begin
      reg_read(1, 1'b1, moderation_offset(1, v), value);
      check(value == 0, $sformatf("VF 1 IRQ_MOD %0d reads %0h after its reset", v, value));
    end
    reg_read(2, 1'b1, moderation_offset(2, 3), value);
    check(value == 64'd8, $sformatf("VF 2 IRQ_MOD 3 reads %0h after the VF 1 reset", value));
    reg_read(0, 1'b0, moderation_offset(0, 9), value);
    check(value == 64'h28_0008, $sformatf("PF IRQ_MOD 9 reads %0h after the VF 1 reset", value));

    // VF 2 keeps its timing, VF 1 lost its window with the reset
    program_entry(1, 3, 1'b0);
    check_window_later(2, 3, 0, taken_two, 8);
    check(message_count(1, 3) == 0, "VF 1 window survived its reset");

    // VF 1 now sends at once, VF 2 still waits its interval
    raise_frames(2, 3, 1'b0, 1, taken_two);
    raise_frames(1, 3, 1'b0, 1, taken_one);
    wait_cycles(MESSAGE_SLACK + 4);
    check(message_count(1, 3) == 1 && message_time(1, 3, 0) <= taken_one + MESSAGE_SLACK,
          "VF 1 after its reset did not send at once");
    check(message_count(2, 3) == 1, "VF 2 sent before its interval");
    check_window_later(2, 3, 1, taken_two, 8);

    // Events to a function in reset leave nothing behind
    cfg_func_ctrl.quiesce_req[2] = 1'b1;
    cfg_func_ctrl.reset_req[2]   = 1'b1;
    raise_frames(2, 3, 1'b0, 1, taken_two);
    wait_cycles(4);
    cfg_func_ctrl.quiesce_req[2] = 1'b0;
    cfg_func_ctrl.reset_req[2]   = 1'b0;
    program_entry(2, 3, 1'b0);
    wait_cycles(10 * TICK);
    check(message_count(2, 3) == 2, "event during a reset was sent");
  endtask

  // ===========================================================================
  // Function range
  // ===========================================================================

  // The last VF of the unit has its whole table and moderation settings. The
  // function after it has none: its table reads 0, and its events are taken
  // and dropped.
  task automatic scenario_vf_range();
    int          last_vf;
    int          missing_vf;
    string       missing_key;
    logic [63:0] value;
    last_vf    = VFS;
    missing_vf = VFS + 1;
    for (int v = 0; v < VF_VECTORS; v++) program_entry(last_vf, v, 1'b0);
    program_entry(0, 5, 1'b0);
    cfg_func_ctrl.msix_enable = '1;

    reg_read(7'(last_vf), 1'b1, table_offset(last_vf, 6), value);
    check(value == entry_addr[last_vf][6], $sformatf("VF %0d entry 6 address reads %0h", last_vf,
                                                     value));
    set_moderation(last_vf, 7, 3, 2);
    reg_read(7'(last_vf), 1'b1, moderation_offset(last_vf, 7), value);
    check(value == (64'd3 | (64'd2 << 16)), $sformatf(
          "VF %0d vector 7 moderation reads %0h", last_vf, value));
    set_moderation(last_vf, 7, 0, 0);

    reg_write(7'(missing_vf), 1'b1, table_offset(missing_vf, 1), 64'hFEE0_1000, 8'h0F);
    reg_write(7'(missing_vf), 1'b1, table_offset(missing_vf, 1) + 20'h8, 64'h1234, 8'hFF);
    reg_read(7'(missing_vf), 1'b1, table_offset(missing_vf, 1), value);
    check(value == 0, $sformatf("function %0d past the last VF reads %0h", missing_vf, value));
    reg_read(7'(missing_vf), 1'b1, 20'(VF_MSIX_PBA), value);
    check(value == 0, $sformatf("function %0d past the last VF has PBA %0h", missing_vf, value));

    for (int round = 0; round < 3; round++) begin
      for (int v = 0; v < VF_VECTORS; v++) begin
        raise(last_vf, v, (v + round) % 2);
        raise(missing_vf, v, (v + round + 1) % 2);
        wait_cycles(30);
      end
      raise(0, 5, round % 2);
      wait_cycles(30);
    end
    wait_cycles(100);

    for (int v = 0; v < VF_VECTORS; v++) begin
      check(message_count(last_vf, v) == 3, $sformatf("VF %0d vector %0d sent %0d messages",
                                                      last_vf, v, message_count(last_vf, v)));
    end
    check(message_count(0, 5) == 3, "PF vector 5 did not send each of its messages");
    missing_key = $sformatf("%0d:", missing_vf);
    foreach (message_times[key]) begin
      check(key.substr(0, missing_key.len() - 1) != missing_key,
            $sformatf("message %s from a function past the last VF", key));
    end
  endtask

  // ===========================================================================
  // Bus Master Enable
  // ===========================================================================

  task automatic set_master(int func, bit value);
    @(posedge clk);
    #1;
    cfg_func_ctrl.bus_master[func] = value;
  endtask

  function automatic logic [19:0] pba_offset(int func);
    return func == 0 ? PF_MSIX_PBA : 20'(VF_MSIX_PBA);
  endfunction

  task automatic check_pba(int func, logic [63:0] expected, string when);
    logic [63:0] value;
    reg_read(7'(func), func != 0, pba_offset(func), value);
    check(value == expected, $sformatf("function %0d PBA %0h %s, expected %0h", func, value, when,
                                       expected));
  endtask

  task automatic wait_presented(int func, int byte_count);
    int waited;
    waited = 0;
    while (!(req_valid && req.func == 7'(func) && req.byte_count == 13'(byte_count))
           && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 200, $sformatf("no request of function %0d presented", func));
  endtask

  // Fault record number n carries IOVA n * 4 KB and function n % 3 + 1
  task automatic send_fault();
    bit accepted;
    @(posedge clk);
    #1;
    fault_valid  = 1'b1;
    fault.func   = 7'((fault_serial % 3) + 1);
    fault.reason = XL_PERMISSION;
    fault.iova   = 64'(fault_serial) * 64'h1000;
    fault.access = ACCESS_WRITE;
    accepted     = 1'b0;
    while (!accepted) begin
      @(negedge clk);
      accepted = fault_ready;
      @(posedge clk);
      #1;
    end
    fault_valid = 1'b0;
    fault_serial++;
  endtask

  task automatic start_fault_queue();
    fq_log              = 4;
    fq_base             = 64'h0000_0041_7000_0000;
    fq_expected_index   = 0;
    fq_written          = 0;
    reg_write(0, 1'b0, PF_FAULTQ_BASE + 20'h00, fq_base);
    reg_write(0, 1'b0, PF_FAULTQ_BASE + 20'h08, 64'h100 | 64'(fq_log));
  endtask

  task automatic check_fault_queue(int written, int dropped, string when);
    logic [63:0] value;
    check(fq_written == written, $sformatf("%0d fault records written %s, expected %0d",
                                           fq_written, when, written));
    reg_read(0, 1'b0, PF_FAULTQ_BASE + 20'h20, value);
    check(value[63:32] == 32'(dropped) && value[0] == (dropped > 0), $sformatf(
          "FQ_STATUS %0h %s, expected %0d dropped", value, when, dropped));
    reg_read(0, 1'b0, PF_FAULTQ_BASE + 20'h18, value);
    check(value == 64'(written), $sformatf("FQ_TAIL %0d %s, expected %0d", value, when, written));
  endtask

  // Events of a function without Bus Master Enable set its PBA bits, and
  // each pending vector sends one message once the bit is set again
  task automatic scenario_bus_master();
    int last_vf;
    int sent;
    int pending;
    last_vf = VFS;
    program_entry(0, 0, 1'b1);
    program_entry(0, 5, 1'b0);
    program_entry(1, 1, 1'b0);
    program_entry(2, 0, 1'b0);
    program_entry(2, 3, 1'b0);
    program_entry(last_vf, 7, 1'b0);
    cfg_func_ctrl.msix_enable = '1;

    // Held in the PBA while clear, other functions unaffected
    set_master(0, 1'b0);
    set_master(2, 1'b0);
    set_master(last_vf, 1'b0);
    raise(2, 0, 1'b1);
    raise(2, 3, 1'b0);
    raise(2, 0, 1'b0);
    raise(last_vf, 7, 1'b0);
    raise(0, 5, 1'b1);
    raise(1, 1, 1'b0);
    wait_cycles(300);
    check(message_count(0, 5) == 0 && message_count(2, 0) == 0 && message_count(2, 3) == 0
          && message_count(last_vf, 7) == 0, "message sent without Bus Master Enable");
    check(message_count(1, 1) == 1, "VF 1 held by the Bus Master Enable of other functions");
    check_pba(0, 64'h20, "without Bus Master Enable");
    check_pba(2, 64'h9, "without Bus Master Enable");
    check_pba(last_vf, 64'h80, "without Bus Master Enable");

    // One message per pending vector once set again
    set_master(0, 1'b1);
    set_master(2, 1'b1);
    set_master(last_vf, 1'b1);
    wait_cycles(100);
    check(message_count(0, 5) == 1 && message_count(2, 0) == 1 && message_count(2, 3) == 1
          && message_count(last_vf, 7) == 1, "pending vectors not sent once after the set");
    check_pba(0, 64'h0, "after the set");
    check_pba(2, 64'h0, "after the set");
    check_pba(last_vf, 64'h0, "after the set");

    // Picked while egress holds a fault record: the message has not been
    // presented when the bit falls, so it returns to the PBA
    start_fault_queue();
    egress_hold = 1'b1;
    send_fault();
    wait_presented(0, 16);
    raise(2, 0, 1'b0);
    wait_cycles(30);
    check(req_valid && req.byte_count == 13'd16, "fault record no longer presented");
    check_pba(2, 64'h0, "with the message picked");
    set_master(2, 1'b0);
    wait_cycles(10);
    check_pba(2, 64'h1, "after the fall with the message picked");
    egress_hold = 1'b0;
    wait_cycles(100);
    check(fq_written == 1, "fault record did not leave");
    check(message_count(2, 0) == 1, "picked message sent without Bus Master Enable");
    set_master(2, 1'b1);
    wait_cycles(50);
    check(message_count(2, 0) == 2, "returned message not sent once after the set");
    check_pba(2, 64'h0, "after the returned message was sent");

    // The fall at every offset from the event: one message or one PBA bit
    for (int offset = 0; offset < 16; offset++) begin
      sent = message_count(2, 3);
      raise(2, 3, offset % 2);
      wait_cycles(offset);
      set_master(2, 1'b0);
      wait_cycles(40);
      reg_read(2, 1'b1, pba_offset(2), value_scratch);
      pending = int'(value_scratch[3]);
      check(message_count(2, 3) - sent + pending == 1, $sformatf(
            "fall %0d cycles after the event: %0d messages and PBA %0h", offset,
            message_count(2, 3) - sent, value_scratch));
      set_master(2, 1'b1);
      wait_cycles(50);
      check(message_count(2, 3) - sent == 1, $sformatf(
            "fall %0d cycles after the event: %0d messages after the set", offset,
            message_count(2, 3) - sent));
    end
    check_pba(2, 64'h0, "after the offsets");
    check(master_violations == 0, "requests presented after the Bus Master Enable fall");
  endtask

  // PF fault records that arrive while the PF has no Bus Master Enable are
  // dropped and counted as for a full queue
  task automatic scenario_bus_master_fault();
    int written;
    int dropped;
    program_entry(0, 0, 1'b1);
    program_entry(1, 2, 1'b0);
    cfg_func_ctrl.msix_enable = '1;
    start_fault_queue();

    for (int n = 0; n < 3; n++) send_fault();
    wait_cycles(30);
    check_fault_queue(3, 0, "with Bus Master Enable");

    set_master(0, 1'b0);
    for (int n = 0; n < 4; n++) send_fault();
    wait_cycles(30);
    check_fault_queue(3, 4, "without Bus Master Enable");

    // The VFs named in the records do not matter
    set_master(0, 1'b1);
    set_master(1, 1'b0);
    set_master(2, 1'b0);
    set_master(3, 1'b0);
    for (int n = 0; n < 3; n++) send_fault();
    wait_cycles(30);
    check_fault_queue(6, 4, "without the VFs' Bus Master Enable");
    set_master(1, 1'b1);
    set_master(2, 1'b1);
    set_master(3, 1'b1);

    // Taken while egress holds a message, not presented when the bit falls
    egress_hold = 1'b1;
    raise(1, 2, 1'b0);
    wait_presented(1, 4);
    send_fault();
    wait_cycles(10);
    check(req_valid && req.func == 7'd1 && req.byte_count == 13'd4, "message no longer presented");
    set_master(0, 1'b0);
    wait_cycles(5);
    egress_hold = 1'b0;
    wait_cycles(50);
    check(message_count(1, 2) == 1, "held message did not leave");
    check_fault_queue(6, 5, "after a taken record lost Bus Master Enable");

    // Written again once set
    set_master(0, 1'b1);
    for (int n = 0; n < 2; n++) send_fault();
    wait_cycles(30);
    check_fault_queue(8, 5, "after the set");
    check_pba(0, 64'h1, "after the fault records");

    // The fall at every offset from a record's arrival: the record is
    // written or dropped, and none is presented late
    written = 8;
    dropped = 5;
    for (int offset = -3; offset < 6; offset++) begin
      fork
        begin
          if (offset > 0) wait_cycles(offset);
          set_master(0, 1'b0);
        end
        begin
          if (offset < 0) wait_cycles(-offset);
          send_fault();
        end
      join
      wait_cycles(30);
      reg_read(0, 1'b0, PF_FAULTQ_BASE + 20'h20, value_scratch);
      check(fq_written - written + int'(value_scratch[63:32]) - dropped == 1, $sformatf(
            "fall %0d cycles after a record: %0d written and %0d dropped", offset,
            fq_written - written, int'(value_scratch[63:32]) - dropped));
      written = fq_written;
      dropped = int'(value_scratch[63:32]);
      set_master(0, 1'b1);
      wait_cycles(10);
    end
    check(master_violations == 0, "requests presented after the Bus Master Enable fall");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    logic [63:0] value;
    int          vector_count;
    scenario = "base";
    void'($value$plusargs("SCENARIO=%s", scenario));
    ready_pct = 90;
    faults    = 40;
    fq_log    = 6;
    errors    = 0;
    checks    = 0;
    void'($value$plusargs("READY_PCT=%d", ready_pct));
    void'($value$plusargs("FAULTS=%d", faults));
    void'($value$plusargs("FQ_LOG=%d", fq_log));
    consume_every = 2;
    min_dropped   = 0;
    void'($value$plusargs("CONSUME_EVERY=%d", consume_every));
    void'($value$plusargs("MIN_DROPPED=%d", min_dropped));
    cfg_func_ctrl = '0;
    cfg_func_ctrl.bus_master = '1;
    egress_hold   = 1'b0;
    fault_serial  = 0;
    master_violations = 0;
    reg_req       = '0;
    reg_req_valid = 1'b0;
    fault_valid   = 1'b0;
    fault         = '0;
    qmgr_valid    = 1'b0;
    qmgr_event    = '0;
    mmio_valid    = 1'b0;
    mmio_event    = '0;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    if (scenario != "base") begin
      case (scenario)
        "mod_lone":      scenario_mod_lone();
        "mod_rate":      scenario_mod_rate();
        "mod_threshold": scenario_mod_threshold();
        "mod_mask":      scenario_mod_mask();
        "mod_flr":       scenario_mod_flr();
        "table_dwords":  scenario_table_dwords();
        "vf_range":      scenario_vf_range();
        "bus_master":       scenario_bus_master();
        "bus_master_fault": scenario_bus_master_fault();
        default: begin
          $error("unknown scenario %s", scenario);
          errors++;
        end
      endcase
      $display("irq %s: %0d checks, %0d errors", scenario, checks, errors);
      if (errors == 0 && checks > 5) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // Reset state of a table entry: address 0, data 0, masked
    reg_read(0, 1'b0, table_offset(0, 3) + 20'h8, value);
    checks++;
    if (value != 64'h1_0000_0000) begin
      $error("PF entry 3 after reset reads %0h, expected masked and zero", value);
      errors++;
    end

    // Program entries of the PF and a few VFs, some masked
    for (int f = 0; f <= TEST_VFS; f++) begin
      vector_count = f == 0 ? 4 : VF_VECTORS;
      for (int v = 0; v < vector_count; v++) program_entry(f, v, (v % 3) == 2);
    end
    cfg_func_ctrl.msix_enable = '1;
    reg_read(2, 1'b1, table_offset(2, 1), value);
    checks++;
    if (value != entry_addr[2][1]) begin
      $error("VF 2 entry 1 address reads %0h", value);
      errors++;
    end

    // Events: unmasked vectors send a message each, masked ones set PBA
    for (int n = 0; n < 200; n++) begin
      int func;
      int vector;
      func   = $urandom_range(0, TEST_VFS);
      vector = func == 0 ? $urandom_range(0, 3) : $urandom_range(0, VF_VECTORS - 1);
      raise(func, vector, n % 2);
      if (!entry_mask[func][vector]) begin
        expected_messages[message_key(7'(func), entry_addr[func][vector], entry_data[func][vector])]
          ++;
      end
      // Space events so that each one is delivered before the next on the
      // same vector, because events on a pending vector are merged.
      repeat (30) @(posedge clk);
    end

    // PBA of VF 1 shows its masked vectors 2 and 5 if they were raised
    reg_read(1, 1'b1, 20'(VF_MSIX_PBA), value);
    checks++;
    if ((value & ~64'h24) != 0) begin
      $error("VF 1 PBA %0h has unmasked vectors pending", value);
      errors++;
    end

    // Unmasking a pending vector sends its message
    raise(1, 2, 1'b0);
    repeat (10) @(posedge clk);
    reg_write(1, 1'b1, table_offset(1, 2) + 20'h8, {32'b0, entry_data[1][2]}, 8'hF0);
    expected_messages[message_key(1, entry_addr[1][2], entry_data[1][2])]++;
    repeat (50) @(posedge clk);

    // Function mask holds messages until cleared
    cfg_func_ctrl.msix_mask[3] = 1'b1;
    raise(3, 0, 1'b0);
    repeat (50) @(posedge clk);
    if (seen_messages.exists(
        message_key(3, entry_addr[3][0], entry_data[3][0])
      ) && seen_messages[message_key(
        3, entry_addr[3][0], entry_data[3][0]
      )] > expected_messages[message_key(
        3, entry_addr[3][0], entry_data[3][0]
      )]) begin
      $error("message sent while the function mask was set");
      errors++;
    end
    expected_messages[message_key(3, entry_addr[3][0], entry_data[3][0])]++;
    cfg_func_ctrl.msix_mask[3] = 1'b0;
    repeat (50) @(posedge clk);

    // Fault queue: records land at base + index * 16 until full, then drop.
    // PF vector 0 is masked first, so fault events stay pending.
    reg_write(0, 1'b0, table_offset(0, 0) + 20'h8, {32'h1, entry_data[0][0]}, 8'hF0);
    entry_mask[0][0]    = 1'b1;
    fq_base             = 64'h0000_0012_3456_0000;
    fq_expected_index   = 0;
    fq_written          = 0;
    fq_dropped_expected = 0;
    reg_write(0, 1'b0, PF_FAULTQ_BASE + 20'h00, fq_base);
    reg_write(0, 1'b0, PF_FAULTQ_BASE + 20'h08, 64'h100 | 64'(fq_log));
    for (int n = 0; n < faults; n++) begin
      logic [63:0] tail;
      @(posedge clk);
      #1;
      fault_valid  = 1'b1;
      fault.func   = 7'((n % 3) + 1);
      fault.reason = XL_PERMISSION;
      fault.iova   = 64'(n) * 64'h1000;
      fault.access = ACCESS_WRITE;
      @(posedge clk);
      while (!fault_ready) @(posedge clk);
      #1;
      fault_valid = 1'b0;
      // Software consumes half of the time, so the queue fills in some runs
      if (n % consume_every == 0) begin
        repeat (40) @(posedge clk);
        reg_read(0, 1'b0, PF_FAULTQ_BASE + 20'h18, tail);
        reg_write(0, 1'b0, PF_FAULTQ_BASE + 20'h10, tail);
      end
    end
    repeat (100) @(posedge clk);
    reg_read(0, 1'b0, PF_FAULTQ_BASE + 20'h20, value);
    checks++;
    if (fq_written + int'(value[63:32]) != faults) begin
      $error("fault records written %0d plus dropped %0d is not %0d", fq_written, value[63:32],
             faults);
      errors++;
    end
    if (int'(value[63:32]) < min_dropped || (min_dropped > 0 && !value[0])) begin
      $error("expected at least %0d dropped records and overflow, status %0h", min_dropped, value);
      errors++;
    end
    if (fq_written < 2) begin
      $error("only %0d fault records written", fq_written);
      errors++;
    end
    reg_read(0, 1'b0, PF_MSIX_PBA, value);
    checks++;
    if (!value[0]) begin
      $error("fault vector not pending");
      errors++;
    end

    // Quiesce acks
    cfg_func_ctrl.quiesce_req[2] = 1'b1;
    repeat (20) @(posedge clk);
    checks++;
    if (!quiesce_ack[2]) begin
      $error("no quiesce ack for VF 2");
      errors++;
    end
    cfg_func_ctrl.reset_req[2] = 1'b1;
    repeat (5) @(posedge clk);
    cfg_func_ctrl.quiesce_req[2] = 1'b0;
    cfg_func_ctrl.reset_req[2]   = 1'b0;
    reg_read(2, 1'b1, table_offset(2, 1), value);
    checks++;
    if (value != 0) begin
      $error("VF 2 table not cleared by its reset: %0h", value);
      errors++;
    end
    repeat (50) @(posedge clk);

    // Every expected message seen exactly as often
    foreach (expected_messages[key]) begin
      checks++;
      if (!seen_messages.exists(key) || seen_messages[key] != expected_messages[key]) begin
        $error("message %s expected %0d times, seen %0d", key, expected_messages[key],
               seen_messages.exists(key) ? seen_messages[key] : 0);
        errors++;
      end
    end
    foreach (seen_messages[key]) begin
      if (!expected_messages.exists(key)) begin
        $error("unexpected message %s", key);
        errors++;
      end
    end

    $display("irq: %0d checks, %0d faults written, %0d errors", checks, fq_written, errors);
    if (errors == 0 && checks > 50) $display("TEST PASSED");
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
