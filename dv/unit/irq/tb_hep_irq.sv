// =============================================================================
// tb_hep_irq.sv : MSI-X messages, masking and fault queue
// =============================================================================

module tb_hep_irq;
  import hep_pkg::*;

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

  hep_irq dut (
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

  logic [63:0] entry_addr             [NUM_FUNC][PF_VECTORS];
  logic [31:0] entry_data             [NUM_FUNC][PF_VECTORS];
  bit          entry_mask             [NUM_FUNC][PF_VECTORS];
  int          expected_messages      [string];
  int          seen_messages          [string];
  int          errors;
  int          checks;
  int          ready_pct;
  int          faults;
  int          fq_log;
  logic [63:0] fq_base;
  int          fq_expected_index;
  int          fq_written;
  int          fq_dropped_expected;
  int          consume_every;
  int          fault_number;
  int          last_fault_number = -1;
  int          min_dropped;

  function automatic string message_key(logic [FUNC_W-1:0] func, logic [63:0] addr,
                                        logic [31:0] value);
    return $sformatf("%0d:%0h:%0h", func, addr, value);
  endfunction

  // ===========================================================================
  // Egress sink: decodes every write and its payload
  // ===========================================================================

  egress_req_t accepted_q[$];

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      accepted_q.push_back(req);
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
    req_ready  <= $urandom_range(0, 99) < ready_pct;
    data_ready <= $urandom_range(0, 99) < ready_pct;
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

  task automatic raise(int func, int vector, bit from_mailbox);
    @(posedge clk);
    #1;
    if (from_mailbox) begin
      mmio_valid        = 1'b1;
      mmio_event.func   = 7'(func);
      mmio_event.vector = 5'(vector);
    end else begin
      qmgr_valid        = 1'b1;
      qmgr_event.func   = 7'(func);
      qmgr_event.vector = 5'(vector);
    end
    @(posedge clk);
    #1;
    mmio_valid = 1'b0;
    qmgr_valid = 1'b0;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    logic [63:0] value;
    int          vector_count;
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
