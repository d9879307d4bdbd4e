// =============================================================================
// tb_hep_xlate.sv : translation unit tests against a reference walk
// =============================================================================

module tb_hep_xlate
  import hep_pkg::*;
#(
  parameter bit PAGE_1G_EN = 1,
  parameter int WALKERS    = XL_WALKERS,
  parameter int WALK_CACHE = XL_WALK_CACHE,
  parameter int WAITERS    = hep_xlate_pkg::XL_WAITERS,
  parameter int PIN_CTXS   = 1 << XL_CTX_W
);

  import tb_hep_xlate_model::*;

  // Each client uses the contexts that have a pin slot in every client
  localparam int NUM_CTX = (PIN_CTXS < XL_PIN_IDS) ? PIN_CTXS : XL_PIN_IDS;
  localparam int INVAL_LIMIT = 512;
  localparam longint WATCHDOG_CYCLES = 400000;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  func_ctrl_t                    cfg_func_ctrl;
  logic           [NUM_FUNC-1:0] quiesce_ack;
  logic           [NUM_FUNC-1:0] reset_ack;
  logic                          eg_walk_valid;
  egress_req_t                   eg_walk;
  logic                          eg_walk_ready;
  logic                          eg_record_valid;
  egress_req_t                   eg_record;
  logic                          eg_record_ready;
  logic                          eg_data_valid;
  egress_data_t                  eg_data;
  logic                          eg_data_ready;
  logic                          alloc_valid;
  tag_alloc_req_t                alloc_req;
  logic                          alloc_ready;
  logic           [   TAG_W-1:0] alloc_tag;
  logic                          done_valid;
  read_done_t                    done;
  logic                          cpl_rd_valid;
  cpl_rd_req_t                   cpl_rd;
  logic                          tag_release_valid;
  logic           [   TAG_W-1:0] tag_release;
  logic                          req_valid         [NUM_XL_CLIENTS];
  xlate_req_t                    req               [NUM_XL_CLIENTS];
  logic                          req_ready         [NUM_XL_CLIENTS];
  logic                          rsp_valid         [NUM_XL_CLIENTS];
  xlate_rsp_t                    rsp               [NUM_XL_CLIENTS];
  logic                          release_valid     [NUM_XL_CLIENTS];
  pin_release_t                  pin_release       [NUM_XL_CLIENTS];
  logic                          fault_valid;
  fault_rec_t                    fault;
  logic                          fault_ready;
  reg_req_t                      reg_req;
  logic                          reg_req_valid;
  logic                          reg_rsp_valid;
  reg_rsp_t                      reg_rsp;

  // Inputs reach the design half a cycle after the testbench sets them, so
  // that no input changes at the clock edge that samples it.
  func_ctrl_t                    dut_cfg_func_ctrl;
  logic                          dut_eg_walk_ready;
  logic                          dut_eg_walk_taken;
  logic                          dut_eg_record_ready;
  bit                            np_block;
  bit                            dut_np_block;
  logic                          dut_eg_data_ready;
  logic                          dut_alloc_ready;
  logic           [   TAG_W-1:0] dut_alloc_tag;
  logic                          dut_done_valid;
  read_done_t                    dut_done;
  logic                          dut_req_valid     [NUM_XL_CLIENTS];
  xlate_req_t                    dut_req           [NUM_XL_CLIENTS];
  logic                          dut_release_valid [NUM_XL_CLIENTS];
  pin_release_t                  dut_pin_release   [NUM_XL_CLIENTS];
  logic                          dut_fault_ready;
  reg_req_t                      dut_reg_req;
  logic                          dut_reg_req_valid;

  always @(negedge clk) begin
    dut_cfg_func_ctrl <= cfg_func_ctrl;
    dut_eg_walk_ready   <= eg_walk_ready;
    dut_eg_record_ready <= eg_record_ready;
    dut_np_block      <= np_block;
    dut_eg_data_ready <= eg_data_ready;
    dut_alloc_ready   <= alloc_ready;
    dut_alloc_tag     <= alloc_tag;
    dut_done_valid    <= done_valid;
    dut_done          <= done;
    dut_req_valid     <= req_valid;
    dut_req           <= req;
    dut_release_valid <= release_valid;
    dut_pin_release   <= pin_release;
    dut_fault_ready   <= fault_ready;
    dut_reg_req       <= reg_req;
    dut_reg_req_valid <= reg_req_valid;
  end

  // Without non-posted credits egress takes no read. A read of a function
  // that quiesces or has Bus Master Enable clear is taken at once and
  // withdrawn, and the tracker ends it as withdrawn.
  logic dut_eg_walk_withdraw;

  assign dut_eg_walk_withdraw = eg_walk_valid && (dut_cfg_func_ctrl.quiesce_req[eg_walk.func] ||
                                                  !dut_cfg_func_ctrl.bus_master[eg_walk.func]);
  assign dut_eg_walk_taken = (dut_eg_walk_ready && !dut_np_block) || dut_eg_walk_withdraw;

  hep_xlate #(
    .PAGE_1G_EN(PAGE_1G_EN),
    .WALKERS   (WALKERS),
    .WALK_CACHE(WALK_CACHE),
    .WAITERS   (WAITERS),
    .PIN_CTXS  (PIN_CTXS)
  ) dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cfg_func_ctrl             (dut_cfg_func_ctrl),
    .xlate_cfg_quiesce_ack     (quiesce_ack),
    .xlate_cfg_reset_ack       (reset_ack),
    .xlate_tlptx_walk_valid    (eg_walk_valid),
    .xlate_tlptx_walk          (eg_walk),
    .tlptx_xlate_walk_ready    (dut_eg_walk_taken),
    .xlate_tlptx_record_valid  (eg_record_valid),
    .xlate_tlptx_record        (eg_record),
    .tlptx_xlate_record_ready  (dut_eg_record_ready),
    .xlate_tlptx_record_data_valid(eg_data_valid),
    .xlate_tlptx_record_data   (eg_data),
    .tlptx_xlate_record_data_ready(dut_eg_data_ready),
    .xlate_cpl_alloc_valid     (alloc_valid),
    .xlate_cpl_alloc           (alloc_req),
    .cpl_xlate_alloc_ready     (dut_alloc_ready),
    .cpl_xlate_alloc_tag       (dut_alloc_tag),
    .cpl_xlate_done_valid      (dut_done_valid),
    .cpl_xlate_done            (dut_done),
    .xlate_cpl_rd_valid        (cpl_rd_valid),
    .xlate_cpl_rd              (cpl_rd),
    .cpl_xlate_rd_data_valid   (1'b0),
    .cpl_xlate_rd_data         ('0),
    .xlate_cpl_release_valid   (tag_release_valid),
    .xlate_cpl_release_tag     (tag_release),
    .client_xlate_req_valid    (dut_req_valid),
    .client_xlate_req          (dut_req),
    .xlate_client_req_ready    (req_ready),
    .xlate_client_rsp_valid    (rsp_valid),
    .xlate_client_rsp          (rsp),
    .client_xlate_release_valid(dut_release_valid),
    .client_xlate_release      (dut_pin_release),
    .xlate_irq_fault_valid     (fault_valid),
    .xlate_irq_fault           (fault),
    .irq_xlate_fault_ready     (dut_fault_ready),
    .mmio_reg_req              (dut_reg_req),
    .mmio_reg_req_valid        (dut_reg_req_valid),
    .reg_mmio_rsp_valid        (reg_rsp_valid),
    .reg_mmio_rsp              (reg_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  host_tables  host;
  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  // Random timing, set by each test
  int          latency_min = 10;
  int          latency_max = 200;
  int          latency_of_func[NUM_FUNC];
  int          ready_pct = 80;
  bit          sample_at_issue;

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("%0d: %s", cycle, text);
    end
  endfunction

  // Functions that have seen an invalidation
  bit inval_seen[NUM_FUNC];

  // Functions whose quiesce request was high in the last few cycles, which
  // covers the stages between the design's decision and its response
  logic [NUM_FUNC-1:0] quiesce_recent;
  logic [NUM_FUNC-1:0] quiesce_history[4];

  always @(posedge clk) begin
    quiesce_history[3] <= quiesce_history[2];
    quiesce_history[2] <= quiesce_history[1];
    quiesce_history[1] <= quiesce_history[0];
    quiesce_history[0] <= dut_cfg_func_ctrl.quiesce_req;
  end

  assign quiesce_recent = dut_cfg_func_ctrl.quiesce_req | quiesce_history[0] | quiesce_history[1]
                        | quiesce_history[2] | quiesce_history[3];

  // Lookups waiting for a response
  int outstanding;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test did not finish in %0d cycles (%0d lookups open, %0d reads open)",
             WATCHDOG_CYCLES, outstanding, pending_reads.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  // ===========================================================================
  // Function control
  // ===========================================================================

  task automatic cfg_init();
    cfg_func_ctrl               = '0;
    cfg_func_ctrl.enable        = '1;
    cfg_func_ctrl.bus_master    = '1;
    cfg_func_ctrl.memory_enable = '1;
  endtask

  function automatic bit func_active(int func);
    return cfg_func_ctrl.enable[func] && cfg_func_ctrl.bus_master[func] &&
        !cfg_func_ctrl.quiesce_req[func] && !cfg_func_ctrl.reset_req[func];
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================

  semaphore reg_lock;

  task automatic reg_write(logic [19:0] offset, logic [63:0] data);
    reg_lock.get();
    @(posedge clk);
    reg_req_valid <= 1'b1;
    reg_req <= '{
      write: 1'b1,
      func: '0,
      vf_bar: 1'b0,
      offset: offset,
      byte_enable: 8'hFF,
      wdata: data
    };
    @(posedge clk);
    reg_req_valid <= 1'b0;
    reg_lock.put();
  endtask

  task automatic reg_read(logic [19:0] offset, output logic [63:0] data);
    int waited;
    reg_lock.get();
    @(posedge clk);
    reg_req_valid <= 1'b1;
    reg_req <= '{
      write: 1'b0,
      func: '0,
      vf_bar: 1'b0,
      offset: offset,
      byte_enable: 8'hFF,
      wdata: '0
    };
    @(posedge clk);
    reg_req_valid <= 1'b0;
    waited = 0;
    while (!reg_rsp_valid) begin
      @(posedge clk);
      waited++;
      if (waited > REG_READ_MAX_CYCLES) begin
        fail("register read not answered");
        break;
      end
    end
    data = reg_rsp.rdata;
    reg_lock.put();
  endtask

  task automatic setup_func(int func, int levels);
    host.setup(func, levels);
    reg_write(PF_XLATE_BASE + 20'(func * 16), {12'd0, host.root[func], 12'd0});
    reg_write(PF_XLATE_BASE + 20'(func * 16 + 8), 64'(levels) | 64'h100);
  endtask

  task automatic set_enable(int func, bit enable);
    host.enable[func] = enable;
    reg_write(PF_XLATE_BASE + 20'(func * 16 + 8), 64'(host.levels[func]) | (64'(enable) << 8));
  endtask

  // ===========================================================================
  // Completion tracker and egress model
  // ===========================================================================

  typedef enum {
    TAG_FREE,
    TAG_ALLOC,
    TAG_ISSUED,
    TAG_DONE
  } tag_state_e;

  typedef struct {
    longint    due;
    int        tag;
    bit [63:0] addr;
    bit [63:0] data;
    bit        withdrawn;
  } pending_read_t;

  tag_state_e    tag_state                    [NUM_TAGS];
  int            tag_func                     [NUM_TAGS];
  pending_read_t pending_reads                [       $];
  read_status_e  inject                       [bit        [63:0]];
  bit            inject_once                  [bit        [63:0]];
  int            reads_total;
  int            reads_of_func                [NUM_FUNC];
  int            withdrawn_of_func            [NUM_FUNC];
  int            requests_of_func             [NUM_FUNC];
  int            reads_of_addr                [bit        [63:0]];
  longint        first_read_of                [bit        [63:0]];
  int            tags_busy;
  int            tags_busy_max;
  int            lines_limit = CPL_WALK_LINES;

  // Records written to host memory
  typedef struct {
    bit [63:0] addr;
    bit [31:0] cookie;
    longint    time_accept;
  } record_t;

  bit      record_open;
  record_t record_next;
  record_t records     [$];

  function automatic int free_tag();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_state[t] == TAG_FREE) return t;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready   <= 1'b0;
      eg_walk_ready   <= 1'b0;
      eg_record_ready <= 1'b0;
      eg_data_ready   <= 1'b0;
      done_valid    <= 1'b0;
      record_open = 1'b0;
    end else begin
      int tag;

      // Tag allocation: walks hold at most their share of lines
      if (alloc_valid && alloc_ready) begin
        expect_true(alloc_req.lines == 1 && !alloc_req.reserved,
                    "walk alloc must ask for one line");
        expect_true(tag_state[alloc_tag] == TAG_FREE, "granted tag busy");
        tag_state[alloc_tag] = TAG_ALLOC;
        tag_func[alloc_tag]  = alloc_req.func;
        tags_busy++;
        if (tags_busy > tags_busy_max) tags_busy_max = tags_busy;
      end
      tag = free_tag();
      alloc_ready <= (tag >= 0) && (tags_busy + 1 <= lines_limit) && ($urandom_range(
        99
      ) < ready_pct);
      alloc_tag <= TAG_W'((tag >= 0) ? tag : 0);

      // Egress
      if (eg_walk_valid && dut_eg_walk_taken && dut_eg_walk_withdraw) begin
        pending_read_t entry;
        expect_true(tag_state[eg_walk.tag] == TAG_ALLOC, "withdrawn read on a tag not allocated");
        expect_true(!dut_cfg_func_ctrl.quiesced[eg_walk.func], "walk read after the quiesce point");
        tag_state[eg_walk.tag] = TAG_ISSUED;
        entry.due       = cycle + 2;
        entry.tag       = eg_walk.tag;
        entry.addr      = eg_walk.addr;
        entry.data      = '0;
        entry.withdrawn = 1'b1;
        pending_reads.push_back(entry);
        withdrawn_of_func[eg_walk.func]++;
      end else if (eg_walk_valid && dut_eg_walk_taken) begin
        expect_true(eg_walk.kind == EG_MEM_RD, "walk port carries another kind");
        begin
          pending_read_t entry;
          expect_true(tag_state[eg_walk.tag] == TAG_ALLOC, "read issued on a tag not allocated");
          expect_true(eg_walk.byte_count == 8 && eg_walk.addr[2:0] == 0, "walk read is one qword");
          expect_true(32'(eg_walk.func) == tag_func[eg_walk.tag], "walk read function");
          expect_true(dut_cfg_func_ctrl.enable[eg_walk.func] &&
                      dut_cfg_func_ctrl.bus_master[eg_walk.func] &&
                      !dut_cfg_func_ctrl.quiesced[eg_walk.func],
                      "walk read leaves for a closed function");
          tag_state[eg_walk.tag] = TAG_ISSUED;
          entry.withdrawn        = 1'b0;
          entry.due             = cycle + longint'($urandom_range(latency_max, latency_min));
          if (latency_of_func[eg_walk.func] > 0) entry.due = cycle + latency_of_func[eg_walk.func];
          entry.tag             = eg_walk.tag;
          entry.addr            = eg_walk.addr;
          entry.data            = host.read(eg_walk.addr);
          pending_reads.push_back(entry);
          reads_total++;
          reads_of_func[eg_walk.func]++;
          if (reads_of_addr.exists(eg_walk.addr)) reads_of_addr[eg_walk.addr]++;
          else reads_of_addr[eg_walk.addr] = 1;
          if (!first_read_of.exists(eg_walk.addr)) first_read_of[eg_walk.addr] = cycle;
        end
      end
      if (eg_record_valid && dut_eg_record_ready) begin
        expect_true(eg_record.kind == EG_MEM_WR, "record port carries another kind");
        begin
          expect_true(!record_open, "record header before the previous payload");
          expect_true(eg_record.func == 0 && eg_record.byte_count == 8 && eg_record.addr[2:0] == 0,
                      "completion record header");
          expect_true(!cfg_func_ctrl.quiesced[0], "record after the PF quiesce point");
          record_open             = 1'b1;
          record_next.addr        = eg_record.addr;
          record_next.time_accept = cycle;
        end
      end
      if (eg_data_valid && eg_data_ready) begin
        expect_true(record_open && eg_data.last && eg_data.data[63:32] == 32'd1,
                    "completion record payload");
        record_next.cookie = eg_data.data[31:0];
        records.push_back(record_next);
        record_open = 1'b0;
      end
      // One ready draw for both request ports
      begin
        bit ready;
        ready = ($urandom_range(99) < ready_pct);
        eg_walk_ready   <= ready;
        eg_record_ready <= ready;
      end
      eg_data_ready <= ($urandom_range(99) < ready_pct);

      // Tag release after the done event
      if (tag_release_valid) begin
        expect_true(tag_state[tag_release] == TAG_DONE, "tag released twice or before done");
        tag_state[tag_release] = TAG_FREE;
        tags_busy--;
      end

      // One done event per cycle, the host read served at that time
      done_valid <= 1'b0;
      foreach (pending_reads[k]) begin
        if (pending_reads[k].due <= cycle) begin
          read_done_t        event_out;
          bit         [63:0] addr;
          addr                  = pending_reads[k].addr;
          event_out.tag         = TAG_W'(pending_reads[k].tag);
          event_out.status      = RD_OK;
          event_out.first_qword = sample_at_issue ? pending_reads[k].data : host.read(addr);
          if (pending_reads[k].withdrawn) begin
            event_out.status      = RD_WITHDRAWN;
            event_out.first_qword = '0;
          end else if (inject.exists(addr)) begin
            event_out.status      = inject[addr];
            event_out.first_qword = '0;
            if (inject_once[addr]) inject.delete(addr);
          end
          tag_state[pending_reads[k].tag] = TAG_DONE;
          done_valid <= 1'b1;
          done       <= event_out;
          pending_reads.delete(k);
          break;
        end
      end
    end
  end

  // ===========================================================================
  // Bus Master Enable monitor
  // ===========================================================================
  // Cycles from the first cycle in which the unit sees Bus Master Enable (or
  // the function's enable) clear to the first cycle from which it presents no
  // new walk tag request, no walk read of a tag asked for after that, and no
  // new completion record of the PF. A tag request already shown is held
  // until its grant, and its read is presented and withdrawn by egress.
  localparam int MASTER_TAG_CYCLES = 3;
  localparam int MASTER_READ_CYCLES = 5;
  localparam int MASTER_RECORD_CYCLES = 2;

  longint clear_from      [NUM_FUNC];
  longint master_changed  [NUM_FUNC];
  longint pf_master_sets  [$];
  longint request_start;
  longint tag_request_time[NUM_TAGS];
  bit     alloc_waiting;
  bit     walk_waiting;
  bit     record_waiting;
  int     held_reads;
  longint seen_tag_cycles;
  longint seen_read_cycles;
  longint seen_record_cycles;

  initial begin
    foreach (clear_from[f]) clear_from[f] = -1;
    foreach (master_changed[f]) master_changed[f] = -1;
    seen_tag_cycles    = 0;
    seen_read_cycles   = 0;
    seen_record_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        bit open;
        open = dut_cfg_func_ctrl.enable[f] && dut_cfg_func_ctrl.bus_master[f];
        if (!open && clear_from[f] < 0) begin
          clear_from[f]     = cycle;
          master_changed[f] = cycle;
        end else if (open && clear_from[f] >= 0) begin
          clear_from[f]     = -1;
          master_changed[f] = cycle;
          if (f == 0) pf_master_sets.push_back(cycle);
        end
      end

      // Walk tag requests
      if (alloc_valid && !alloc_waiting) begin
        int f;
        f             = alloc_req.func;
        request_start = cycle;
        requests_of_func[f]++;
        if (clear_from[f] >= 0) begin
          if (cycle - clear_from[f] + 1 > seen_tag_cycles) begin
            seen_tag_cycles = cycle - clear_from[f] + 1;
          end
          expect_true(cycle < clear_from[f] + MASTER_TAG_CYCLES, $sformatf(
                      "walk tag request of function %0d %0d cycles after its Bus Master Enable fell",
                      f, cycle - clear_from[f]));
        end
      end
      if (alloc_valid && alloc_ready) tag_request_time[alloc_tag] = request_start;
      alloc_waiting = alloc_valid && !alloc_ready;

      // Walk reads, withdrawn or not
      if (eg_walk_valid && !walk_waiting) begin
        int f;
        f = eg_walk.func;
        if (clear_from[f] >= 0) begin
          if (tag_request_time[eg_walk.tag] < clear_from[f] + MASTER_TAG_CYCLES &&
              cycle >= clear_from[f] + MASTER_READ_CYCLES) begin
            held_reads++;
          end else if (cycle - clear_from[f] + 1 > seen_read_cycles) begin
            seen_read_cycles = cycle - clear_from[f] + 1;
          end
          expect_true(cycle < clear_from[f] + MASTER_READ_CYCLES ||
                      tag_request_time[eg_walk.tag] < clear_from[f] + MASTER_TAG_CYCLES,
                      $sformatf("walk read of function %0d %0d cycles after its Bus Master Enable fell",
                                f, cycle - clear_from[f]));
        end
      end
      walk_waiting = eg_walk_valid && !dut_eg_walk_taken;

      // Completion records
      if (eg_record_valid && !record_waiting && clear_from[0] >= 0) begin
        if (cycle - clear_from[0] + 1 > seen_record_cycles) begin
          seen_record_cycles = cycle - clear_from[0] + 1;
        end
        expect_true(cycle < clear_from[0] + MASTER_RECORD_CYCLES, $sformatf(
                    "completion record %0d cycles after the PF's Bus Master Enable fell",
                    cycle - clear_from[0]));
      end
      record_waiting = eg_record_valid && !dut_eg_record_ready;
    end
  end

  // Latest cycle before the given one in which the PF's Bus Master Enable was set again
  function automatic longint pf_master_set_before(longint at);
    longint latest;
    latest = -1;
    foreach (pf_master_sets[k]) begin
      if (pf_master_sets[k] < at && pf_master_sets[k] > latest) latest = pf_master_sets[k];
    end
    return latest;
  endfunction

  // ===========================================================================
  // Translation clients
  // ===========================================================================

  lookup_item queue_of        [NUM_XL_CLIENTS] [      $];
  lookup_item presented       [NUM_XL_CLIENTS];
  lookup_item owner           [NUM_XL_CLIENTS] [NUM_CTX];
  bit         ctx_busy        [NUM_XL_CLIENTS] [NUM_CTX];
  lookup_item pins            [             $];
  int         responses;
  int         faults_expected;

  // Fault records in response order, and counts of those taken
  fault_rec_t fault_queue     [             $];
  int         faults_of       [NUM_FUNC] [8];

  task automatic issue(lookup_item item);
    item.issue_time = cycle;
    outstanding++;
    queue_of[item.client].push_back(item);
  endtask

  task automatic wait_done(lookup_item item);
    while (!item.done) @(posedge clk);
  endtask

  task automatic release_pin(lookup_item item);
    item.manual_release = 1'b0;
    item.release_time   = cycle;
  endtask

  // Free context of a client, or -1
  function automatic int free_ctx(int client);
    int start;
    start = $urandom_range(NUM_CTX - 1);
    for (int k = 0; k < NUM_CTX; k++) begin
      int c;
      c = (start + k) % NUM_CTX;
      if (!ctx_busy[client][c]) return c;
    end
    return -1;
  endfunction

  function automatic void check_response(lookup_item item, xlate_rsp_t got);
    xlate_status_e        status;
    bit            [63:0] phys;
    page_size_e           size;
    bit            [63:0] entries[$];
    bit                   toggled;
    toggled = master_changed[item.func] >= item.issue_time - 8;
    host.walk(item.func, item.iova, item.access(), toggled || func_active(item.func), status, phys,
              size, entries);
    foreach (entries[k]) begin
      if (inject.exists(entries[k])) status = XL_READ_ERROR;
    end
    checks++;
    // A Bus Master Enable change while the lookup is open may refuse it. A
    // walk read withdrawn by egress ends the walk the same way.
    if (toggled && got.status == XL_VF_DISABLED) begin
      return;
    end
    if (got.status != status) begin
      fail($sformatf(
           "func %0d iova %h %s: status %s, reference %s",
           item.func,
           item.iova,
           item.write ? "write" : "read",
           got.status.name(),
           status.name()
           ));
    end else if (status == XL_OK) begin
      longint to_end;
      // A walk overtaken by an invalidation of another page of its function
      // may fill a 4 KB entry of a large page
      if (inval_seen[item.func] && got.page_size == PAGE_4K) size = PAGE_4K;
      to_end = (longint'(1) << (12 + 9 * int'(size))) - longint'(item.iova & ((64'd1 << (12 + 9 * int'(size))) - 1));
      if (got.phys_addr != phys || got.page_size != size || longint'(got.bytes_to_end) != to_end) begin
        fail($sformatf(
             "func %0d iova %h: phys %h size %s to_end %0d, reference %h %s %0d",
             item.func,
             item.iova,
             got.phys_addr,
             got.page_size.name(),
             got.bytes_to_end,
             phys,
             size.name(),
             to_end
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        req_valid[c]     <= 1'b0;
        release_valid[c] <= 1'b0;
        presented[c] = null;
      end
      fault_ready <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        lookup_item item;

        // Responses
        if (rsp_valid[c]) begin
          item = owner[c][rsp[c].ctx];
          if (item == null) begin
            fail($sformatf("response on idle context %0d of client %0d", rsp[c].ctx, c));
          end else begin
            owner[c][rsp[c].ctx] = null;
            item.rsp             = rsp[c];
            item.rsp_time        = cycle;
            item.done            = 1'b1;
            responses++;
            outstanding--;
            if (item.check) check_response(item, rsp[c]);
            if (rsp[c].status == XL_OK) begin
              item.release_time = cycle + longint'(item.hold);
              pins.push_back(item);
            end else begin
              // A lookup refused by its own function's reset writes no record
              if (!(rsp[c].status == XL_VF_DISABLED && quiesce_recent[item.func])) begin
                fault_queue.push_back('{func: FUNC_W'(item.func), reason: rsp[c].status,
                                      iova: item.iova, access : item.access()});
              end
              ctx_busy[c][rsp[c].ctx] = 1'b0;
            end
          end
        end

        // Requests, held until taken
        if (req_valid[c] && req_ready[c]) begin
          item               = presented[c];
          owner[c][item.ctx] = item;
          if (!item.pin) begin
            // A prefetch has no response: its context is free at once
            owner[c][item.ctx]    = null;
            ctx_busy[c][item.ctx] = 1'b0;
            item.done             = 1'b1;
            outstanding--;
          end
          presented[c] = null;
          req_valid[c] <= 1'b0;
        end
        if ((presented[c] == null) && (queue_of[c].size() != 0) && ($urandom_range(99) < 70)) begin
          int ctx;
          ctx = free_ctx(c);
          if (ctx >= 0) begin
            item             = queue_of[c].pop_front();
            item.ctx         = ctx;
            ctx_busy[c][ctx] = 1'b1;
            presented[c]     = item;
            req_valid[c] <= 1'b1;
            req[c] <= '{
              ctx: XL_CTX_W'(ctx),
              func: FUNC_W'(item.func),
              iova: item.iova,
              access : item.access(),
              pin: item.pin
            };
          end
        end

        // Releases, one per client per cycle
        release_valid[c] <= 1'b0;
        foreach (pins[k]) begin
          if ((pins[k].client == c) && !pins[k].manual_release && (pins[k].release_time <= cycle)) begin
            release_valid[c] <= 1'b1;
            pin_release[c]   <= '{ctx: pins[k].rsp.ctx, handle: pins[k].rsp.handle};
            pins[k].released             = 1'b1;
            pins[k].release_time         = cycle;
            ctx_busy[c][pins[k].rsp.ctx] = 1'b0;
            pins.delete(k);
            break;
          end
        end
      end

      // Fault records, in the order of the fault responses
      if (fault_valid && fault_ready) begin
        faults_of[fault.func][fault.reason]++;
        checks++;
        if (fault_queue.size() == 0) begin
          fail($sformatf("fault record with no faulting response: func %0d reason %s iova %h",
                         fault.func, fault.reason.name(), fault.iova));
        end else begin
          fault_rec_t expected;
          expected = fault_queue.pop_front();
          if (fault !== expected) begin
            fail($sformatf(
                 "fault record func %0d reason %s iova %h, expected func %0d %s %h",
                 fault.func,
                 fault.reason.name(),
                 fault.iova,
                 expected.func,
                 expected.reason.name(),
                 expected.iova
                 ));
          end
        end
      end
      fault_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // ===========================================================================
  // Invalidation commands and pin history
  // ===========================================================================

  typedef struct {
    int        func;
    int        scope;
    bit [63:0] addr;
    bit [63:0] len;
    bit [31:0] cookie;
    longint    time_write;
  } command_t;

  command_t          commands               [bit        [31:0]];
  bit                allow_discard;
  lookup_item        history                [       $];
  bit         [31:0] cookie_next = 32'h1000;

  task automatic invalidate(int func, int scope, bit [63:0] addr, bit [63:0] len,
                            output bit [31:0] cookie);
    command_t        command;
    logic     [63:0] status;
    // Keep the queue from overflowing unless a test wants discards
    if (!allow_discard) begin
      reg_read(PF_INVAL_BASE + 20'h20, status);
      while (status[3:0] == 0) begin
        wait_cycles(20);
        reg_read(PF_INVAL_BASE + 20'h20, status);
      end
    end
    inval_seen[func] = 1'b1;
    cookie           = cookie_next;
    cookie_next++;
    reg_write(PF_INVAL_BASE + 20'h00, {cookie, 22'd0, 2'(scope), 1'b0, 7'(func)});
    reg_write(PF_INVAL_BASE + 20'h08, addr);
    reg_write(PF_INVAL_BASE + 20'h10, len);
    command.func       = func;
    command.scope      = scope;
    command.addr       = addr;
    command.len        = len;
    command.cookie     = cookie;
    command.time_write = cycle + 1;
    commands[cookie]   = command;
    reg_write(PF_INVAL_BASE + 20'h18, 64'h0000_0001_0000_0000 + 64'(cookie) * 8);
  endtask

  function automatic int record_index(bit [31:0] cookie);
    foreach (records[k]) begin
      if (records[k].cookie == cookie) return k;
    end
    return -1;
  endfunction

  task automatic wait_record(bit [31:0] cookie, int limit, output longint at);
    int waited;
    waited = 0;
    at     = -1;
    while (record_index(
      cookie
    ) < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (record_index(cookie) < 0) begin
      fail($sformatf("no completion record for cookie %h in %0d cycles", cookie, limit));
    end else begin
      at = records[record_index(cookie)].time_accept;
    end
  endtask

  function automatic bit overlaps(command_t command, lookup_item item);
    bit [63:0] size_bytes;
    bit [63:0] base;
    bit [63:0] last;
    if (item.func != command.func) return 1'b0;
    size_bytes = 64'd1 << (12 + 9 * int'(item.rsp.page_size));
    base       = item.iova & ~(size_bytes - 1);
    last       = base + size_bytes - 1;
    case (command.scope)
      0:       return (command.addr >= base) && (command.addr <= last);
      1:       return (base < command.addr + command.len) && (last >= command.addr);
      default: return 1'b1;
    endcase
  endfunction

  // Every record: written after each overlapping pin that was held before the
  // command, and within the latency limit of the last such release.
  task automatic check_records();
    foreach (records[k]) begin
      command_t command;
      longint   last;
      if (!commands.exists(records[k].cookie)) begin
        fail($sformatf("record with unknown cookie %h", records[k].cookie));
        continue;
      end
      command = commands[records[k].cookie];
      checks++;
      if (records[k].addr != 64'h0000_0001_0000_0000 + 64'(records[k].cookie) * 8) begin
        fail("record address");
      end
      last = command.time_write;
      if (pf_master_set_before(records[k].time_accept) > last) begin
        last = pf_master_set_before(records[k].time_accept);
      end
      foreach (history[h]) begin
        lookup_item item;
        item = history[h];
        if (item.done && item.rsp.status == XL_OK && item.pin && overlaps(
            command, item
          ) && item.rsp_time < records[k].time_accept) begin
          if (item.rsp_time < command.time_write &&
              (!item.released || item.release_time >= records[k].time_accept)) begin
            fail($sformatf("record %h before the release of a pin on %h", command.cookie, item.iova
                 ));
          end
          if (item.released && item.release_time < records[k].time_accept &&
              item.release_time > last) begin
            last = item.release_time;
          end
        end
      end
      if (records[k].time_accept - last > INVAL_LIMIT) begin
        fail($sformatf(
             "record %h came %0d cycles after the last overlapping release (write %0d, record %0d)",
             command.cookie,
             records[k].time_accept - last,
             command.time_write,
             records[k].time_accept
             ));
      end
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic lookup_item make(int client, int func, bit [63:0] iova, bit write, bit pin,
                                      int hold = 4);
    lookup_item item;
    item        = new();
    item.client = client;
    item.func   = func;
    item.iova   = iova;
    item.write  = write;
    item.pin    = pin;
    item.hold   = hold;
    history.push_back(item);
    return item;
  endfunction

  task automatic lookup(int client, int func, bit [63:0] iova, bit write, output lookup_item item);
    item = make(client, func, iova, write, 1'b1);
    issue(item);
    wait_done(item);
  endtask

  task automatic settle(int limit = 20000);
    int waited;
    waited = 0;
    while ((outstanding != 0 || pins.size() != 0 || pending_reads.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    foreach (commands[cookie]) begin
      while (record_index(
        cookie
      ) < 0 && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (record_index(cookie) < 0) fail($sformatf("command %h never completed", cookie));
    end
    repeat (20) @(posedge clk);
    if (outstanding != 0) fail($sformatf("%0d lookups never answered", outstanding));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "tb_hep_xlate_tests.svh"

  initial begin
    string name;
    reg_lock = new(1);
    host     = new(PAGE_1G_EN);
    errors   = 0;
    checks   = 0;
    cycle    = 0;
    foreach (tag_state[t]) tag_state[t] = TAG_FREE;
    cfg_init();
    reg_req_valid = 1'b0;
    reg_req       = '0;
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      req_valid[c]     = 1'b0;
      req[c]           = '0;
      release_valid[c] = 1'b0;
      pin_release[c]   = '0;
      for (int x = 0; x < NUM_CTX; x++) begin
        owner[c][x]    = null;
        ctx_busy[c][x] = 1'b0;
      end
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (300) @(posedge clk);

    if (!$value$plusargs("test=%s", name)) name = "sizes";
    $display("test %s", name);
    run_test(name);
    settle();
    check_records();
    if (fault_queue.size() != 0) fail($sformatf("%0d fault records missing", fault_queue.size()));

    $display("checks %0d errors %0d reads %0d max tags %0d", checks, errors, reads_total,
             tags_busy_max);
    $display("after a Bus Master Enable clear, last seen at cycle: tag request %0d, read %0d, record %0d; held reads %0d",
             seen_tag_cycles, seen_read_cycles, seen_record_cycles, held_reads);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
