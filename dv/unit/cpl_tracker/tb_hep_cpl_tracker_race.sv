// =============================================================================
// tb_hep_cpl_tracker_race.sv : PF reset and timeout sweep races
// =============================================================================

module tb_hep_cpl_tracker_race;
  import hep_pkg::*;

  // ===========================================================================
  // Clock, reset, design
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SWEEP_BOUND = 2 * NUM_TAGS + 8;
  localparam int STEP3_BOUND = 16;
  localparam int RACE_OFFSETS = 8;
  localparam int VF_FUNC = 1;
  localparam int MEET_READS = 8;
  localparam int STRAY_TAG = 200;
  localparam int FINISH_READS = 24;
  localparam int FINISH_BOUND = 24;
  localparam int HELD_WATCH = 2000;
  localparam int REUSE_READS = 160;
  localparam int REUSE_BOUND = 8;
  localparam int NOTICE_DELAY_MAX = 5;

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          cpl_valid;
  tlp_beat_t                     cpl_beat;
  cpl_hdr_t                      cpl_hdr;
  logic                          err_valid;
  err_event_t                    err;
  logic                          abort_valid;
  logic                          abort_target;
  logic           [  FUNC_W-1:0] abort_func;
  logic                          sent_valid;
  logic           [   TAG_W-1:0] sent_tag;
  logic                          drop_valid;
  logic           [   TAG_W-1:0] drop_tag;
  logic           [NUM_FUNC-1:0] outstanding;
  func_ctrl_t                    cfg_func_ctrl;
  logic           [NUM_FUNC-1:0] quiesce_ack;
  logic           [NUM_FUNC-1:0] reset_ack;
  logic                          alloc_valid   [NUM_CPL_CLIENTS];
  tag_alloc_req_t                alloc         [NUM_CPL_CLIENTS];
  logic                          alloc_ready   [NUM_CPL_CLIENTS];
  logic           [   TAG_W-1:0] alloc_tag     [NUM_CPL_CLIENTS];
  logic                          done_valid    [NUM_CPL_CLIENTS];
  read_done_t                    done          [NUM_CPL_CLIENTS];
  logic                          rd_valid      [NUM_CPL_CLIENTS];
  cpl_rd_req_t                   rd            [NUM_CPL_CLIENTS];
  logic                          rd_data_valid [NUM_CPL_CLIENTS];
  logic           [  DATA_W-1:0] rd_data       [NUM_CPL_CLIENTS];
  logic                          release_valid [NUM_CPL_CLIENTS];
  logic           [   TAG_W-1:0] release_tag   [NUM_CPL_CLIENTS];
  reg_req_t                      reg_req;
  logic                          reg_req_valid;
  logic                          reg_rsp_valid;
  reg_rsp_t                      reg_rsp;

  always #2 clk = ~clk;

  hep_cpl_tracker dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tlprx_cpl_valid         (cpl_valid),
    .tlprx_cpl_beat          (cpl_beat),
    .tlprx_cpl_hdr           (cpl_hdr),
    .tlptx_cpl_sent_valid    (sent_valid),
    .tlptx_cpl_sent_tag      (sent_tag),
    .tlptx_cpl_drop_valid    (drop_valid),
    .tlptx_cpl_drop_tag      (drop_tag),
    .cpl_cfg_err_valid       (err_valid),
    .cpl_cfg_err             (err),
    .cpl_cfg_abort_valid     (abort_valid),
    .cpl_cfg_abort_target    (abort_target),
    .cpl_cfg_abort_func      (abort_func),
    .cpl_cfg_outstanding     (outstanding),
    .cfg_func_ctrl           (cfg_func_ctrl),
    .cpl_cfg_quiesce_ack     (quiesce_ack),
    .cpl_cfg_reset_ack       (reset_ack),
    .client_cpl_alloc_valid  (alloc_valid),
    .client_cpl_alloc        (alloc),
    .cpl_client_alloc_ready  (alloc_ready),
    .cpl_client_alloc_tag    (alloc_tag),
    .cpl_client_done_valid   (done_valid),
    .cpl_client_done         (done),
    .client_cpl_rd_valid     (rd_valid),
    .client_cpl_rd           (rd),
    .cpl_client_rd_data_valid(rd_data_valid),
    .cpl_client_rd_data      (rd_data),
    .client_cpl_release_valid(release_valid),
    .client_cpl_release_tag  (release_tag),
    .mmio_reg_req            (reg_req),
    .mmio_reg_req_valid      (reg_req_valid),
    .reg_mmio_rsp_valid      (reg_rsp_valid),
    .reg_mmio_rsp            (reg_rsp)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int           errors;
  int           checks;
  longint       cycle;
  int           timeout_cycles;
  bit           stream_on;
  bit           stream_clients;
  int           stream_reads;
  int           stream_done;
  longint       stream_cycles;
  longint       stream_done_cycles;

  // Tag state seen by the clients: granted, and granted before the last PF reset
  bit           held               [NUM_TAGS];
  bit           stale              [NUM_TAGS];
  longint       granted_at         [NUM_TAGS];
  bit           silent             [NUM_TAGS];
  read_status_e answer             [NUM_TAGS];

  longint       sent_at            [NUM_TAGS];
  longint       finish_latency_max;
  int           finish_late;
  int           silent_tag;
  longint       silent_done_at;
  int           stale_done;

  always @(posedge clk) cycle++;

  // ===========================================================================
  // Egress: every granted read leaves a few cycles after its grant
  // ===========================================================================
  // A read of a PF reset still sends its notice after the reset, which the
  // tracker must ignore.

  typedef struct {
    int     tag;
    longint due;
  } notice_t;

  notice_t notices  [$];
  longint  notice_at[NUM_TAGS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        if (alloc_valid[c] && alloc_ready[c]) begin
          notice_at[alloc_tag[c]] = 0;
          notices.push_back('{tag: int'(alloc_tag[c]),
                              due: cycle + longint'($urandom_range(1, NOTICE_DELAY_MAX))});
        end
      end
    end
  end

  initial begin
    sent_valid = 1'b0;
    sent_tag   = '0;
    drop_valid = 1'b0;
    drop_tag   = '0;
    foreach (notice_at[t]) notice_at[t] = 0;
    forever begin
      @(posedge clk);
      #2;
      sent_valid = 1'b0;
      // Egress has no read in flight at a PF reset, so the notices of reads
      // granted before it are never sent
      if (cfg_func_ctrl.reset_req[PF_FUNC]) begin
        notices.delete();
      end else if (notices.size() != 0 && notices[0].due <= cycle) begin
        notice_t n;
        n                = notices.pop_front();
        sent_valid       = 1'b1;
        sent_tag         = TAG_W'(n.tag);
        notice_at[n.tag] = cycle;
      end
    end
  end

  // ===========================================================================
  // Completions: one beat each, queued by tag, one sent a cycle
  // ===========================================================================
  // A completion of a granted read waits until the read has left.

  int           cpl_queue    [$];
  logic [127:0] stray_headers[$];

  function automatic cpl_hdr_t read_header(int tag);
    cpl_hdr_t h;
    h            = '0;
    h.tag        = TAG_W'(tag);
    h.status     = CPL_SC;
    h.byte_count = 12'd8;
    h.lower_addr = 7'h08;
    h.length_dw  = 10'd2;
    return h;
  endfunction

  initial begin
    cpl_valid = 1'b0;
    cpl_beat  = '0;
    cpl_hdr   = '0;
    forever begin
      @(posedge clk);
      #1;
      cpl_valid = 1'b0;
      if (cpl_queue.size() != 0
          && (cpl_queue[0] >= NUM_TAGS || (notice_at[cpl_queue[0]] != 0
                                           && notice_at[cpl_queue[0]] < cycle))) begin
        int tag;
        tag                 = cpl_queue.pop_front();
        cpl_valid           = 1'b1;
        cpl_beat            = '0;
        cpl_beat.sop        = 1'b1;
        cpl_beat.eop        = 1'b1;
        cpl_beat.eop_dw     = 4'd4;
        cpl_beat.data[95:0] = {$urandom(), $urandom(), $urandom()};
        cpl_hdr             = read_header(tag);
        if (tag < NUM_TAGS && answer[tag] inside {RD_UR, RD_CA}) begin
          cpl_hdr.status    = (answer[tag] == RD_UR) ? CPL_UR : CPL_CA;
          cpl_hdr.length_dw = '0;
        end
        if (tag < NUM_TAGS) cpl_hdr.poisoned = answer[tag] == RD_POISON;
        if (tag >= NUM_TAGS) stray_headers.push_back(cpl_beat.data[127:0]);
        else sent_at[tag] = cycle;
      end
    end
  end

  // ===========================================================================
  // Clients
  // ===========================================================================

  task automatic grant(int client, int func, int lines, output int tag);
    @(posedge clk);
    #1;
    alloc_valid[client]    = 1'b1;
    alloc[client].func     = FUNC_W'(func);
    alloc[client].lines    = READ_LINES_W'(lines);
    alloc[client].reserved = 1'b0;
    @(posedge clk);
    while (!alloc_ready[client]) @(posedge clk);
    tag = int'(alloc_tag[client]);
    #1;
    alloc_valid[client] = 1'b0;
    checks++;
    if (held[tag]) begin
      $error("tag %0d granted while still in use", tag);
      errors++;
    end
    held[tag]       = 1'b1;
    stale[tag]      = 1'b0;
    granted_at[tag] = cycle;
    answer[tag]     = RD_OK;
  endtask

  // Done monitor: a done event of a read granted before a PF reset is an
  // error, any other is released at once
  for (genvar c = 0; c < NUM_CPL_CLIENTS; c++) begin : g_done
    always @(posedge clk) begin
      if (rst_n) begin
        #1;
        release_valid[c] = 1'b0;
        if (done_valid[c]) begin
          int tag;
          tag = int'(done[c].tag);
          checks++;
          if (stale[tag]) begin
            $error("done event for tag %0d, a read from before the PF reset", tag);
            errors++;
            stale_done++;
          end else if (!held[tag]) begin
            $error("done event for tag %0d that client %0d did not hold", tag, c);
            errors++;
          end else begin
            if (silent[tag]) begin
              silent_done_at = cycle;
              if (done[c].status != RD_TIMEOUT) begin
                $error("tag %0d: status %s, expected a timeout", tag, done[c].status.name());
                errors++;
              end
            end else if (done[c].status != answer[tag]) begin
              $error("tag %0d: status %s, expected %s", tag, done[c].status.name(),
                     answer[tag].name());
              errors++;
            end
            if (stream_on) stream_done_cycles++;
            if (!silent[tag] && stream_clients) begin
              if (cycle - sent_at[tag] > finish_latency_max)
                finish_latency_max = cycle - sent_at[tag];
              if (cycle - sent_at[tag] > FINISH_BOUND) finish_late++;
            end
            stream_done++;
            held[tag]        = 1'b0;
            silent[tag]      = 1'b0;
            release_valid[c] = 1'b1;
            release_tag[c]   = TAG_W'(tag);
          end
        end
      end
    end
  end

  // Stream clients: a request every cycle while streaming, held until its
  // grant, and every read answered at once
  int silence_requests;
  int client_reads     [NUM_CPL_CLIENTS];

  for (genvar c = 0; c < NUM_CPL_CLIENTS; c++) begin : g_stream
    always @(posedge clk) begin
      if (rst_n && stream_clients) begin
        bit granted;
        granted = alloc_valid[c] && alloc_ready[c];
        if (granted) begin
          int tag;
          tag = int'(alloc_tag[c]);
          checks++;
          if (held[tag]) begin
            $error("tag %0d granted while still in use", tag);
            errors++;
          end
          held[tag]       = 1'b1;
          stale[tag]      = 1'b0;
          granted_at[tag] = cycle;
          answer[tag]     = RD_OK;
          if (c == CPL_CLIENT_QMGR && silence_requests != 0) begin
            silent[tag] = 1'b1;
            silence_requests--;
          end else begin
            cpl_queue.push_back(tag);
            stream_reads++;
            client_reads[c]++;
          end
        end
        #1;
        alloc_valid[c]    = (alloc_valid[c] && !granted) || stream_on;
        alloc[c].func     = '0;
        alloc[c].lines    = READ_LINES_W'(1);
        alloc[c].reserved = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Registers and function control
  // ===========================================================================

  task automatic write_timeout(int cycles);
    @(posedge clk);
    #1;
    reg_req             = '0;
    reg_req.write       = 1'b1;
    reg_req.offset      = PF_CPL_BASE;
    reg_req.byte_enable = '1;
    reg_req.wdata       = 64'(cycles);
    reg_req_valid       = 1'b1;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
  endtask

  task automatic pf_reset_pulse();
    @(posedge clk);
    #1;
    cfg_func_ctrl.reset_req[PF_FUNC] = 1'b1;
    @(posedge clk);
    #1;
    cfg_func_ctrl.reset_req[PF_FUNC] = 1'b0;

    // Done events are held off while the reset is asserted, and any after it
    // belongs to a read the reset has ended
    foreach (held[t]) begin
      if (held[t]) begin
        stale[t] = 1'b1;
        held[t]  = 1'b0;
      end
    end
  endtask

  // Step 3 of a function reset: no read of the function may stay outstanding
  task automatic function_reset(int func, int bound);
    int waited;
    @(posedge clk);
    #1;
    cfg_func_ctrl.reset_req[func] = 1'b1;
    waited                        = 0;
    while (outstanding[func] && waited < bound) begin
      @(posedge clk);
      #1;
      waited++;
    end
    checks++;
    if (outstanding[func]) begin
      $error("function %0d reset: reads still outstanding %0d cycles into step 3 (count %0d)",
             func, bound, dut.outstanding_q[func]);
      errors++;
    end
    cfg_func_ctrl.reset_req[func] = 1'b0;
  endtask

  // ===========================================================================
  // PF reset with done events in flight
  // ===========================================================================
  // A read of a VF finishes by its completion while a PF reset is asserted at
  // each cycle around its finish. Nothing of the VF is in flight after the
  // reset, so step 3 of the next reset of the VF must end at once.

  task automatic pf_reset_race();
    for (int offset = 0; offset < RACE_OFFSETS; offset++) begin
      int tag;
      grant(CPL_CLIENT_XLATE, VF_FUNC, 1, tag);
      repeat (2) @(posedge clk);
      cpl_queue.push_back(tag);
      repeat (offset) @(posedge clk);
      pf_reset_pulse();
      repeat (12) @(posedge clk);
      function_reset(VF_FUNC, STEP3_BOUND);
      repeat (4) @(posedge clk);
    end
    checks++;
    if (stale_done != 0) begin
      $error("%0d done events of reads from before a PF reset", stale_done);
      errors++;
    end
  endtask

  // ===========================================================================
  // Timeout under a continuous completion stream
  // ===========================================================================
  // One descriptor read gets no completion while every other read is answered
  // at once. Tag reuse waits for the retire scan, so the stream finishes a
  // read in about two cycles of three, which is as much as the tag pool
  // sustains. The timeout must still be reported within SWEEP_BOUND cycles of
  // CPL_TIMEOUT. At a CPL_TIMEOUT of 3,100 a sweep that waits for a free slot
  // reaches the tag too late.

  task automatic sweep_starve();
    longint deadline;
    longint started;
    int     tag;
    write_timeout(timeout_cycles);
    grant(CPL_CLIENT_QMGR, 0, 1, tag);
    silent[tag]    = 1'b1;
    silent_tag     = tag;
    silent_done_at = 0;
    while (notice_at[tag] == 0) @(posedge clk);
    deadline = notice_at[tag] + timeout_cycles + SWEEP_BOUND;
    stream_clients = 1'b1;
    stream_on      = 1'b1;
    started        = cycle;
    while (silent_done_at == 0 && cycle < deadline + 2000) @(posedge clk);
    stream_cycles = cycle - started;
    stream_on     = 1'b0;
    repeat (8) @(posedge clk);
    checks++;
    if (silent_done_at == 0) begin
      $error("tag %0d: no timeout within %0d cycles of CPL_TIMEOUT", silent_tag,
             SWEEP_BOUND + 2000);
      errors++;
    end else if (silent_done_at > deadline) begin
      $error("tag %0d: timeout reported %0d cycles after CPL_TIMEOUT, bound %0d", silent_tag,
             silent_done_at - notice_at[silent_tag] - timeout_cycles, SWEEP_BOUND);
      errors++;
    end
    $display(
      "sweep_starve: %0d reads (%0d, %0d, %0d by client) in %0d cycles, done events in %0d%% of them",
      stream_reads, client_reads[0], client_reads[1], client_reads[2], stream_cycles,
      100 * stream_done_cycles / stream_cycles);
    checks++;
    if (100 * stream_done_cycles < 60 * stream_cycles) begin
      $error("completion stream too thin to load the finish slot");
      errors++;
    end

    // Every streamed read reports
    while (cpl_queue.size() != 0) @(posedge clk);
    repeat (4 * NUM_TAGS) @(posedge clk);
    checks++;
    if (stream_done != stream_reads + 1 || outstanding != '0) begin
      $error("%0d of %0d reads reported, outstanding %0h", stream_done, stream_reads + 1,
             outstanding);
      errors++;
    end
  endtask

  // ===========================================================================
  // Timeouts meeting unexpected completions
  // ===========================================================================
  // Descriptor reads of several VFs get no completion, and completions for a
  // tag that was never granted arrive in about three cycles of four around
  // their timeouts, with runs of every cycle. Each timeout and each
  // unexpected completion must reach AER once, with its own function and
  // header, whatever else took the error output in its cycle.

  int           meet_cycles;
  int           timeout_reports[NUM_FUNC];
  logic [127:0] stray_reported [       $];
  int           other_reports;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.sweep_take && dut.cpl_unexpected) meet_cycles++;
      if (err_valid) begin
        case (err.kind)
          ERR_CPL_TIMEOUT: begin
            timeout_reports[err.func]++;
            if (err.header != '0) begin
              $error("timeout report of function %0d carries a header", err.func);
              errors++;
            end
          end
          ERR_UNEXPECTED_CPL: stray_reported.push_back(err.header);
          default:            other_reports++;
        endcase
      end
    end
  end

  task automatic error_meet();
    longint expire;
    int     tag;
    int     sent;
    write_timeout(timeout_cycles);
    for (int r = 0; r < MEET_READS; r++) begin
      grant(CPL_CLIENT_QMGR, VF_FUNC + r, 1, tag);
      silent[tag] = 1'b1;
    end
    expire = cycle + timeout_cycles;

    // Stray completions from well before the first timeout to well after
    // the last, with the sweep taking one at most every 2 * NUM_TAGS cycles
    while (cycle < expire - NUM_TAGS) @(posedge clk);
    sent = 0;
    while (cycle < expire + 3 * NUM_TAGS) begin
      @(posedge clk);
      if (cycle % 64 < 24 || $urandom_range(3) != 0) begin
        cpl_queue.push_back(STRAY_TAG);
        sent++;
      end
    end
    while (cpl_queue.size() != 0) @(posedge clk);
    repeat (4 * NUM_TAGS) @(posedge clk);

    $display("error_meet: %0d stray completions, %0d cycles where a timeout met one", sent,
             meet_cycles);
    checks++;
    if (meet_cycles == 0) begin
      $error("no timeout met an unexpected completion in its cycle");
      errors++;
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      int expected;
      expected = (f >= VF_FUNC && f < VF_FUNC + MEET_READS) ? 1 : 0;
      checks++;
      if (timeout_reports[f] != expected) begin
        $error("function %0d: %0d timeout reports, expected %0d", f, timeout_reports[f], expected);
        errors++;
      end
    end
    checks++;
    if (stray_reported.size() != sent || stray_headers.size() != sent) begin
      $error("%0d unexpected completions sent, %0d reported", sent, stray_reported.size());
      errors++;
    end else begin
      foreach (stray_headers[i]) begin
        if (stray_reported[i] != stray_headers[i]) begin
          $error("unexpected completion %0d reported with another header", i);
          errors++;
          break;
        end
      end
    end
    checks++;
    if (other_reports != 0) begin
      $error("%0d reports of another kind", other_reports);
      errors++;
    end
    foreach (silent[t]) begin
      checks++;
      if (silent[t]) begin
        $error("tag %0d: no done event for its timeout", t);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Finishes meeting timeouts
  // ===========================================================================
  // Descriptor reads granted a few hundred cycles apart get no completion,
  // while a stream of reads is answered at once. A read whose finish meets
  // one of the timeouts in the finish slot must still report within
  // FINISH_BOUND cycles of its completion.

  int finish_meets;

  always @(posedge clk) begin
    if (rst_n && dut.sweep_take && dut.done_ready) finish_meets++;
  end

  task automatic finish_meet();
    longint stop_at;
    write_timeout(timeout_cycles);
    stream_clients = 1'b1;
    stream_on      = 1'b1;
    for (int r = 0; r < FINISH_READS; r++) begin
      silence_requests++;
      repeat (timeout_cycles / 2) @(posedge clk);
    end
    stop_at = cycle + timeout_cycles + 4 * NUM_TAGS;
    while (cycle < stop_at) begin
      bit any_silent;
      any_silent = 1'b0;
      foreach (silent[t]) any_silent |= silent[t];
      if (!any_silent) break;
      @(posedge clk);
    end
    stream_on = 1'b0;
    while (cpl_queue.size() != 0) @(posedge clk);
    repeat (4 * NUM_TAGS) @(posedge clk);

    $display("finish_meet: %0d reads, %0d finishes met a timeout, latency up to %0d cycles",
             stream_reads, finish_meets, finish_latency_max);
    checks++;
    if (finish_meets == 0) begin
      $error("no finish met a timeout in the finish slot");
      errors++;
    end
    checks++;
    if (finish_late != 0) begin
      $error("%0d done events later than %0d cycles after their completion, up to %0d",
             finish_late, FINISH_BOUND, finish_latency_max);
      errors++;
    end
    foreach (silent[t]) begin
      checks++;
      if (silent[t]) begin
        $error("tag %0d: no done event for its timeout", t);
        errors++;
      end
    end
    checks++;
    if (stream_done != stream_reads + FINISH_READS || outstanding != '0) begin
      $error("%0d of %0d reads reported, outstanding %0h", stream_done,
             stream_reads + FINISH_READS, outstanding);
      errors++;
    end
  endtask

  // ===========================================================================
  // Held timeout report across a PF reset
  // ===========================================================================
  // A descriptor read of a VF gets no completion, and unexpected completions
  // arrive every cycle from before its timeout until after a PF reset, so the
  // timeout report is held on its tag when the reset comes. No timeout may
  // reach AER after the reset, and the tag must return to the pool once its
  // quarantine is over.

  int     late_timeouts;
  longint held_reset_at;

  // Stops the stray stream. It lives in the module because Verilator hands a
  // task's automatic variable to a join_none branch as a copy taken at the
  // fork, so a flag of the task would never reach the branch.
  bit     strays_on;

  always @(posedge clk) begin
    if (rst_n && held_reset_at != 0 && cycle > held_reset_at && err_valid
        && err.kind == ERR_CPL_TIMEOUT) begin
      late_timeouts++;
      $error("timeout of function %0d reported %0d cycles after the PF reset", err.func,
             cycle - held_reset_at);
    end
  end

  task automatic held_reset();
    longint expire;
    int     tag;
    write_timeout(timeout_cycles);
    grant(CPL_CLIENT_QMGR, VF_FUNC, 1, tag);
    silent[tag] = 1'b1;
    expire      = cycle + timeout_cycles;

    // Strays every cycle from before the timeout until after the reset
    strays_on   = 1'b1;
    fork
      while (strays_on) begin
        @(posedge clk);
        if (cpl_queue.size() < 4) cpl_queue.push_back(STRAY_TAG);
      end
    join_none
    while (cycle < expire - NUM_TAGS) @(posedge clk);
    while (silent[tag] && cycle < expire + 4 * NUM_TAGS) @(posedge clk);
    repeat (4) @(posedge clk);
    checks++;
    if (silent[tag]) begin
      $error("tag %0d: no timeout within %0d cycles of CPL_TIMEOUT", tag, 4 * NUM_TAGS);
      errors++;
    end
    checks++;
    if (dut.report_held_q == '0) begin
      $error("no timeout report held before the PF reset");
      errors++;
    end
    pf_reset_pulse();
    held_reset_at = cycle;
    repeat (8) @(posedge clk);
    strays_on = 1'b0;
    while (cpl_queue.size() != 0) @(posedge clk);

    // The reset sets CPL_TIMEOUT back to its default, so the quarantine is
    // shortened again before waiting for it
    write_timeout(timeout_cycles);
    repeat (HELD_WATCH) @(posedge clk);
    checks++;
    if (late_timeouts != 0) begin
      $error("%0d timeout reports after the PF reset", late_timeouts);
      errors++;
    end
    checks++;
    if (dut.tag_free_q != '1) begin
      $error("tags not back in the pool %0d cycles after the PF reset: %h", HELD_WATCH,
             ~dut.tag_free_q);
      errors++;
    end
  endtask

  // ===========================================================================
  // TX share
  // ===========================================================================
  // TX reads of each size from 1 to 8 lines get no completion and are
  // requested back to back until no grant comes for SHARE_IDLE cycles. The
  // grants must stop exactly where a TX tag or the lines of the share run
  // out. The reads then time out and are released, which must return every
  // line to the share and every pair to the free list. The last round is cut
  // by a PF reset instead, which must do the same.

  localparam int SHARE_IDLE = 64;

  int     share_granted;
  int     share_lines;

  longint share_last_grant;

  // One grant of the held TX request, noted as a read without completions
  task automatic tx_share_take(bit silence);
    int tag;
    tag = int'(alloc_tag[CPL_CLIENT_DMA_TX]);
    checks++;
    if (held[tag] || tag >= CPL_TX_TAGS) begin
      $error("TX tag %0d granted while in use or outside the TX range", tag);
      errors++;
    end
    held[tag]        = 1'b1;
    stale[tag]       = 1'b0;
    silent[tag]      = silence;
    granted_at[tag]  = cycle;
    share_last_grant = cycle;
  endtask

  task automatic tx_share_round(int lines, bit reset_instead);
    int     expected;
    longint idle;
    share_granted = 0;
    share_lines   = 0;
    expected      = CPL_TX_LINES / lines;
    if (expected > CPL_TX_TAGS) expected = CPL_TX_TAGS;
    @(posedge clk);
    #1;
    alloc_valid[CPL_CLIENT_DMA_TX]    = 1'b1;
    alloc[CPL_CLIENT_DMA_TX].func     = FUNC_W'(VF_FUNC);
    alloc[CPL_CLIENT_DMA_TX].lines    = READ_LINES_W'(lines);
    alloc[CPL_CLIENT_DMA_TX].reserved = 1'b0;
    idle                              = 0;
    while (idle < SHARE_IDLE) begin
      @(posedge clk);
      if (alloc_ready[CPL_CLIENT_DMA_TX]) begin
        tx_share_take(!reset_instead);
        share_granted++;
        share_lines += lines;
        idle = 0;
      end else begin
        idle++;
      end
      #1;
    end
    checks++;
    if (share_granted != expected) begin
      $error("%0d-line TX reads: %0d granted, expected %0d", lines, share_granted, expected);
      errors++;
    end
    checks++;
    if (int'(dut.tx_free_lines) != CPL_TX_LINES - share_lines) begin
      $error("%0d-line TX reads: %0d lines free with %0d taken", lines, dut.tx_free_lines,
             share_lines);
      errors++;
    end

    // The request stays up until the first read ends and frees its lines, and
    // the read it then gets has no completion either
    if (reset_instead) begin
      pf_reset_pulse();
      write_timeout(timeout_cycles);
    end
    while (!alloc_ready[CPL_CLIENT_DMA_TX]) @(posedge clk);
    tx_share_take(1'b1);
    #1;
    alloc_valid[CPL_CLIENT_DMA_TX] = 1'b0;

    // Every read times out and is released by the done monitor
    while (cycle < share_last_grant + NOTICE_DELAY_MAX + timeout_cycles + SWEEP_BOUND) begin
      @(posedge clk);
    end
    foreach (silent[t]) begin
      if (silent[t]) begin
        $error("TX tag %0d: no timeout", t);
        errors++;
        silent[t] = 1'b0;
      end
    end

    // Quarantine, retirement and the return of the pairs
    repeat (timeout_cycles + 2 * SWEEP_BOUND + CPL_TX_LINES) @(posedge clk);
    checks++;
    if (int'(dut.tx_free_lines) != CPL_TX_LINES || dut.tag_free_q != '1
        || int'(dut.u_alloc.pair_count) + int'(dut.u_alloc.stage_count_q) != dut.TX_PAIRS) begin
      $error("%0d-line TX reads: after their end %0d lines free, %0d pairs back, tags %h in use",
             lines, dut.tx_free_lines, dut.u_alloc.pair_count + dut.u_alloc.stage_count_q,
             ~dut.tag_free_q);
      errors++;
    end
  endtask

  task automatic tx_share();
    write_timeout(timeout_cycles);
    for (int lines = 1; lines <= READ_LINES_MAX; lines++) begin
      tx_share_round(lines, 1'b0);
      $display("tx_share: %0d-line reads, %0d granted", lines, share_granted);
    end
    tx_share_round(3, 1'b1);
    $display("tx_share: 3-line reads cut by a PF reset, %0d granted", share_granted);
  endtask

  // ===========================================================================
  // TX tag reuse
  // ===========================================================================
  // Every TX tag is taken and a request waits. One read at a time, picked at
  // random, is then answered, and the waiting request must get its tag within
  // REUSE_BOUND cycles of the release. Reads take 1 to 8 lines, as many as
  // the share leaves room for once the answered read is released.

  task automatic tx_reuse();
    int     taken;
    int     lines_used;
    int     lines_next;
    int     tag_lines   [CPL_TX_TAGS];
    int     tag;
    int     late;
    longint released_at;
    longint wait_cycles;
    longint wait_max;
    bit     answered;

    taken    = 0;
    late     = 0;
    wait_max = 0;
    write_timeout(timeout_cycles);
    @(posedge clk);
    #1;
    alloc_valid[CPL_CLIENT_DMA_TX]    = 1'b1;
    alloc[CPL_CLIENT_DMA_TX].func     = FUNC_W'(VF_FUNC);
    alloc[CPL_CLIENT_DMA_TX].lines    = READ_LINES_W'(2);
    alloc[CPL_CLIENT_DMA_TX].reserved = 1'b0;
    lines_used                        = 0;
    while (taken < CPL_TX_TAGS) begin
      @(posedge clk);
      if (alloc_ready[CPL_CLIENT_DMA_TX]) begin
        tx_share_take(1'b0);
        tag_lines[alloc_tag[CPL_CLIENT_DMA_TX]] = 2;
        lines_used += 2;
        taken++;
      end
      #1;
    end

    for (int read = 0; read < REUSE_READS; read++) begin
      tag = $urandom_range(CPL_TX_TAGS - 1);
      cpl_queue.push_back(tag);
      answered    = 1'b0;
      released_at = 0;
      while (!answered) begin
        @(posedge clk);
        if (release_valid[CPL_CLIENT_DMA_TX] && int'(release_tag[CPL_CLIENT_DMA_TX]) == tag) begin
          released_at = cycle;
        end
        if (alloc_ready[CPL_CLIENT_DMA_TX]) begin
          checks++;
          if (int'(alloc_tag[CPL_CLIENT_DMA_TX]) != tag) begin
            $error("TX tag %0d granted, expected tag %0d, the only one released",
                   alloc_tag[CPL_CLIENT_DMA_TX], tag);
            errors++;
          end
          wait_cycles = cycle - released_at;
          if (wait_cycles > wait_max) wait_max = wait_cycles;
          if (wait_cycles > REUSE_BOUND) late++;
          tx_share_take(1'b0);
          lines_used += int'(alloc[CPL_CLIENT_DMA_TX].lines) - tag_lines[tag];
          tag_lines[tag] = int'(alloc[CPL_CLIENT_DMA_TX].lines);
          answered       = 1'b1;
        end
        #1;
        if (answered) begin
          lines_next = $urandom_range(READ_LINES_MAX, 1);
          if (lines_next > CPL_TX_LINES - lines_used) lines_next = CPL_TX_LINES - lines_used;
          if (lines_next < 1) lines_next = 1;
          alloc[CPL_CLIENT_DMA_TX].lines = READ_LINES_W'(lines_next);
        end
      end
    end
    alloc_valid[CPL_CLIENT_DMA_TX] = 1'b0;

    checks++;
    if (late != 0) begin
      $error("%0d of %0d TX tags granted again more than %0d cycles after their release", late,
             REUSE_READS, REUSE_BOUND);
      errors++;
    end
    $display("tx_reuse: %0d reads, release to grant %0d cycles at most", REUSE_READS, wait_max);

    // The reads left are answered and every tag and line comes back
    for (int t = 0; t < CPL_TX_TAGS; t++) cpl_queue.push_back(t);
    repeat (CPL_TX_TAGS + 2 * SWEEP_BOUND + CPL_TX_LINES) @(posedge clk);
    checks++;
    if (int'(dut.tx_free_lines) != CPL_TX_LINES || dut.tag_free_q != '1) begin
      $error("tx_reuse: at the end %0d lines free, tags %h in use", dut.tx_free_lines,
             ~dut.tag_free_q);
      errors++;
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    errors             = 0;
    checks             = 0;
    stale_done         = 0;
    stream_on          = 1'b0;
    stream_clients     = 1'b0;
    silence_requests   = 0;
    client_reads       = '{default: 0};
    stream_reads       = 0;
    stream_done        = 0;
    stream_done_cycles = 0;
    meet_cycles        = 0;
    finish_meets       = 0;
    finish_latency_max = 0;
    finish_late        = 0;
    timeout_reports    = '{default: 0};
    other_reports      = 0;
    late_timeouts      = 0;
    held_reset_at      = 0;
    strays_on          = 1'b0;
    timeout_cycles     = 400;
    void'($value$plusargs("TIMEOUT=%d", timeout_cycles));
    poisoned_reports = 0;
    abort_reports    = '{0, 0};
    foreach (held[t]) begin
      held[t]   = 1'b0;
      stale[t]  = 1'b0;
      silent[t] = 1'b0;
      answer[t] = RD_OK;
    end
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      alloc_valid[c]   = 1'b0;
      alloc[c]         = '0;
      rd_valid[c]      = 1'b0;
      rd[c]            = '0;
      release_valid[c] = 1'b0;
      release_tag[c]   = '0;
    end
    cfg_func_ctrl = '0;
    reg_req       = '0;
    reg_req_valid = 1'b0;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (300) @(posedge clk);

    if ($test$plusargs("TX_REUSE")) tx_reuse();
    if ($test$plusargs("PF_RESET_RACE")) pf_reset_race();
    if ($test$plusargs("SWEEP_STARVE")) sweep_starve();
    if ($test$plusargs("ERROR_MEET")) error_meet();
    if ($test$plusargs("FINISH_MEET")) finish_meet();
    if ($test$plusargs("HELD_RESET")) held_reset();
    if ($test$plusargs("TX_SHARE")) tx_share();
    if ($test$plusargs("QUIESCE_ERRORS")) quiesce_errors();

    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // ===========================================================================
  // Poisoned, UR and CA completions of a function in reset
  // ===========================================================================
  // Walk reads of a VF end with a poisoned, a UR and a CA completion, first
  // while the VF is in reset and then while it is not. Only the second round
  // may reach AER or the Status bits, each once under the VF.

  int poisoned_reports;
  int abort_reports    [2];

  always @(posedge clk) begin
    if (rst_n && err_valid && err.kind == ERR_POISONED) begin
      checks++;
      if (int'(err.func) != VF_FUNC) begin
        $error("poisoned completion reported under function %0d", err.func);
        errors++;
      end
      poisoned_reports++;
    end
    if (rst_n && abort_valid) begin
      checks++;
      if (int'(abort_func) != VF_FUNC) begin
        $error("UR or CA completion reported under function %0d", abort_func);
        errors++;
      end
      abort_reports[abort_target]++;
    end
  end

  task automatic quiesce_errors();
    read_status_e kinds[3] = '{RD_POISON, RD_UR, RD_CA};
    for (int round = 0; round < 2; round++) begin
      bit in_reset;
      in_reset         = round == 0;
      poisoned_reports = 0;
      abort_reports    = '{0, 0};
      @(posedge clk);
      #1;
      cfg_func_ctrl.quiesce_req[VF_FUNC] = in_reset;
      foreach (kinds[k]) begin
        int tag;
        grant(CPL_CLIENT_XLATE, VF_FUNC, 1, tag);
        answer[tag] = kinds[k];
        cpl_queue.push_back(tag);
      end
      while (cpl_queue.size() != 0) @(posedge clk);
      repeat (4 * NUM_TAGS) @(posedge clk);
      #1;
      cfg_func_ctrl.quiesce_req[VF_FUNC] = 1'b0;
      $display("quiesce_errors: %s reset, %0d poisoned, %0d UR and %0d CA reports",
               in_reset ? "in" : "out of", poisoned_reports, abort_reports[0], abort_reports[1]);
      checks++;
      if (poisoned_reports != (in_reset ? 0 : 1) || abort_reports[0] != (in_reset ? 0 : 1)
          || abort_reports[1] != (in_reset ? 0 : 1)) begin
        $error("%s reset: %0d poisoned, %0d UR and %0d CA reports", in_reset ? "in" : "out of",
               poisoned_reports, abort_reports[0], abort_reports[1]);
        errors++;
      end
    end
    checks++;
    if (outstanding != '0) begin
      $error("reads outstanding after the last completion: %0h", outstanding);
      errors++;
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
