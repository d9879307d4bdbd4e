// =============================================================================
// tb_hep_cpl_tracker_notice.sv : sent and drop notices from egress
// =============================================================================

module tb_hep_cpl_tracker_notice;
  import hep_pkg::*;

  // ===========================================================================
  // Clock, reset, design
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SWEEP_BOUND = 2 * NUM_TAGS + 8;
  localparam int NOTICE_LATENCY = 3;
  localparam int DROP_BOUND = 8;
  localparam int REUSE_BOUND = 2 * NUM_TAGS + 16;
  localparam int TIMED_READS = 12;
  localparam int VF_FUNC = 3;

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          cpl_valid;
  tlp_beat_t                     cpl_beat;
  cpl_hdr_t                      cpl_hdr;
  logic                          sent_valid;
  logic           [   TAG_W-1:0] sent_tag;
  logic                          drop_valid;
  logic           [   TAG_W-1:0] drop_tag;
  logic                          err_valid;
  err_event_t                    err;
  logic                          abort_valid;
  logic                          abort_target;
  logic           [  FUNC_W-1:0] abort_func;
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
  // The cycle count steps at the falling edge, so that a monitor at the
  // rising edge and a driver after it read the same count.

  int           errors;
  int           checks;
  int           timeout_cycles;
  longint       cycle;
  int           done_count    [NUM_TAGS];
  longint       done_at       [NUM_TAGS];
  read_status_e done_status   [NUM_TAGS];
  int           timeouts_logged;
  int           unexpected_logged;
  int           other_logged;

  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        if (done_valid[c]) begin
          done_count[done[c].tag]++;
          done_at[done[c].tag]     = cycle;
          done_status[done[c].tag] = done[c].status;
        end
      end
      if (err_valid) begin
        case (err.kind)
          ERR_CPL_TIMEOUT:    timeouts_logged++;
          ERR_UNEXPECTED_CPL: unexpected_logged++;
          default:            other_logged++;
        endcase
      end
    end
  end

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  task automatic expect_equal(longint value, longint expected, string what);
    checks++;
    if (value != expected) fail($sformatf("%s: %0d, expected %0d", what, value, expected));
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // Returns the edge at which the tracker takes the notice
  task automatic notify(bit sent, int sent_number, bit drop, int drop_number,
                        output longint taken_at);
    @(posedge clk);
    #1;
    sent_valid = sent;
    sent_tag   = TAG_W'(sent_number);
    drop_valid = drop;
    drop_tag   = TAG_W'(drop_number);
    taken_at   = cycle + 1;
    @(posedge clk);
    #1;
    sent_valid = 1'b0;
    drop_valid = 1'b0;
  endtask

  task automatic grant(int client, int func, output int tag);
    @(posedge clk);
    #1;
    alloc_valid[client]    = 1'b1;
    alloc[client].func     = FUNC_W'(func);
    alloc[client].lines    = READ_LINES_W'(1);
    alloc[client].reserved = 1'b0;
    @(posedge clk);
    while (!alloc_ready[client]) @(posedge clk);
    tag = int'(alloc_tag[client]);
    #1;
    alloc_valid[client] = 1'b0;
    done_count[tag]     = 0;
    done_at[tag]        = 0;
  endtask

  task automatic release_tag_of(int client, int tag);
    @(posedge clk);
    #1;
    release_valid[client] = 1'b1;
    release_tag[client]   = TAG_W'(tag);
    @(posedge clk);
    #1;
    release_valid[client] = 1'b0;
  endtask

  // One completion of 8 bytes at offset 8, the whole read
  task automatic complete(int tag);
    @(posedge clk);
    #1;
    cpl_valid           = 1'b1;
    cpl_beat            = '0;
    cpl_beat.sop        = 1'b1;
    cpl_beat.eop        = 1'b1;
    cpl_beat.eop_dw     = 4'd4;
    cpl_beat.data[95:0] = {$urandom(), $urandom(), $urandom()};
    cpl_hdr             = '0;
    cpl_hdr.tag         = TAG_W'(tag);
    cpl_hdr.status      = CPL_SC;
    cpl_hdr.byte_count  = 12'd8;
    cpl_hdr.lower_addr  = 7'h08;
    cpl_hdr.length_dw   = 10'd2;
    @(posedge clk);
    #1;
    cpl_valid = 1'b0;
  endtask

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

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // A read that never leaves does not time out
  // ===========================================================================

  task automatic unsent_no_timeout();
    int     tag;
    longint dropped_at;
    grant(CPL_CLIENT_QMGR, VF_FUNC, tag);
    wait_cycles(3 * timeout_cycles + SWEEP_BOUND);
    expect_equal(done_count[tag], 0, "done events of a read that never left");
    expect_equal(timeouts_logged, 0, "timeouts logged for a read that never left");
    checks++;
    if (outstanding[VF_FUNC] !== 1'b1) fail("read that never left not counted outstanding");

    // Egress then drops it, which ends it
    notify(1'b0, 0, 1'b1, tag, dropped_at);
    wait_cycles(DROP_BOUND + 2);
    expect_equal(done_count[tag], 1, "done events after the drop");
    checks++;
    if (done_status[tag] != RD_WITHDRAWN) fail($sformatf("dropped read ended %s", done_status[tag].name()));
    expect_equal(timeouts_logged, 0, "timeouts logged after the drop");
    checks++;
    if (outstanding[VF_FUNC] !== 1'b0) fail("dropped read still counted outstanding");
  endtask

  // ===========================================================================
  // The timeout is counted from the sent notice
  // ===========================================================================
  // Reads leave from zero to twice CPL_TIMEOUT after their grant, at spread
  // phases of the sweep. Each must time out no earlier than CPL_TIMEOUT after
  // its notice and no later than the sweep bound and the notice latency.

  task automatic sent_timeout();
    int     tags     [TIMED_READS];
    longint notice_at[TIMED_READS];
    longint latest;
    longint earliest;
    earliest = longint'(timeout_cycles) * 4;
    latest   = 0;
    for (int r = 0; r < TIMED_READS; r++) begin
      grant(CPL_CLIENT_QMGR, VF_FUNC, tags[r]);
      wait_cycles($urandom_range(0, 2 * timeout_cycles / TIMED_READS));
    end
    for (int r = 0; r < TIMED_READS; r++) begin
      wait_cycles(r == 0 ? timeout_cycles + 37 : $urandom_range(1, 3 * NUM_TAGS / 2));
      notify(1'b1, tags[r], 1'b0, 0, notice_at[r]);
    end
    wait_cycles(timeout_cycles + SWEEP_BOUND + 16);
    for (int r = 0; r < TIMED_READS; r++) begin
      longint delay;
      expect_equal(done_count[tags[r]], 1, $sformatf("done events of tag %0d", tags[r]));
      checks++;
      if (done_status[tags[r]] != RD_TIMEOUT) fail($sformatf("tag %0d did not time out", tags[r]));
      delay = done_at[tags[r]] - notice_at[r];
      if (delay < earliest) earliest = delay;
      if (delay > latest) latest = delay;
      checks++;
      if (delay < timeout_cycles || delay > timeout_cycles + SWEEP_BOUND + NOTICE_LATENCY) begin
        fail($sformatf("tag %0d: done %0d cycles after its sent notice, window %0d to %0d",
                       tags[r], delay, timeout_cycles,
                       timeout_cycles + SWEEP_BOUND + NOTICE_LATENCY));
      end
    end
    expect_equal(timeouts_logged, TIMED_READS, "timeouts logged");
    $display("sent_timeout: done %0d to %0d cycles after the sent notice, CPL_TIMEOUT %0d",
             earliest, latest, timeout_cycles);
  endtask

  // ===========================================================================
  // A dropped read ends at once, and its tag comes back without quarantine
  // ===========================================================================

  task automatic drop_done();
    int     tags     [NUM_CPL_CLIENTS];
    int     again;
    longint dropped_at;
    longint released_at;
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      grant(c, VF_FUNC, tags[c]);
    end
    wait_cycles(timeout_cycles / 2);
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      notify(1'b0, 0, 1'b1, tags[c], dropped_at);
      wait_cycles(DROP_BOUND);
      expect_equal(done_count[tags[c]], 1, $sformatf("done events of dropped tag %0d", tags[c]));
      checks++;
      if (done_count[tags[c]] == 1
          && (done_status[tags[c]] != RD_WITHDRAWN || done_at[tags[c]] > dropped_at + DROP_BOUND)) begin
        fail($sformatf("dropped tag %0d: done %s %0d cycles after the notice", tags[c],
                       done_status[tags[c]].name(), done_at[tags[c]] - dropped_at));
      end
    end
    expect_equal(timeouts_logged + unexpected_logged + other_logged, 0, "AER events of drops");
    $display("drop_done: done %0d cycles after the drop notice",
             done_at[tags[NUM_CPL_CLIENTS-1]] - dropped_at);

    // The descriptor tag is released, and once the retire scan has passed it
    // it is the lowest free descriptor tag, so the next grant takes it. A
    // quarantine would hold it for CPL_TIMEOUT.
    release_tag_of(CPL_CLIENT_QMGR, tags[CPL_CLIENT_QMGR]);
    released_at = cycle;
    wait_cycles(REUSE_BOUND);
    grant(CPL_CLIENT_QMGR, VF_FUNC, again);
    checks++;
    if (again != tags[CPL_CLIENT_QMGR]) begin
      fail($sformatf("tag %0d released, tag %0d granted %0d cycles later", tags[CPL_CLIENT_QMGR],
                     again, cycle - released_at));
    end
    checks++;
    if (dut.quarantine_q != '0) fail("a tag is in quarantine after drops only");
  endtask

  // ===========================================================================
  // A completion for a read that has not left is unexpected
  // ===========================================================================

  task automatic unsent_unexpected();
    int     tag;
    longint sent_at;
    grant(CPL_CLIENT_QMGR, VF_FUNC, tag);
    wait_cycles(20);
    complete(tag);
    wait_cycles(20);
    expect_equal(unexpected_logged, 1, "unexpected completions logged before the notice");
    expect_equal(done_count[tag], 0, "done events from a completion before the notice");

    // The read itself is not affected
    notify(1'b1, tag, 1'b0, 0, sent_at);
    wait_cycles(10);
    complete(tag);
    wait_cycles(20);
    expect_equal(done_count[tag], 1, "done events after the read's own completion");
    checks++;
    if (done_status[tag] != RD_OK) fail($sformatf("tag %0d ended %s", tag, done_status[tag].name()));
    expect_equal(unexpected_logged, 1, "unexpected completions logged in all");
  endtask

  // ===========================================================================
  // Drop and sent notices in one cycle
  // ===========================================================================

  task automatic drop_sent_same();
    int     dropped;
    int     kept;
    longint taken_at;
    grant(CPL_CLIENT_QMGR, VF_FUNC, dropped);
    grant(CPL_CLIENT_QMGR, VF_FUNC, kept);
    wait_cycles(30);
    notify(1'b1, kept, 1'b1, dropped, taken_at);
    wait_cycles(DROP_BOUND);
    expect_equal(done_count[dropped], 1, "done events of the dropped read");
    expect_equal(done_count[kept], 0, "done events of the sent read before its completion");
    checks++;
    if (done_count[dropped] == 1 && done_status[dropped] != RD_WITHDRAWN) begin
      fail($sformatf("dropped read ended %s", done_status[dropped].name()));
    end
    complete(kept);
    wait_cycles(20);
    expect_equal(done_count[kept], 1, "done events of the sent read");
    checks++;
    if (done_status[kept] != RD_OK) fail($sformatf("sent read ended %s", done_status[kept].name()));
    expect_equal(timeouts_logged + unexpected_logged + other_logged, 0, "AER events");
  endtask

  // ===========================================================================
  // Drops during a burst of timeouts
  // ===========================================================================
  // Reads sent two cycles apart have equal ages when the sweep reaches them,
  // so they time out as one burst, one every other cycle. Reads are dropped
  // and other reads completed during the burst, so that withdrawn finishes
  // wait behind timeouts and held finishes. Every dropped read must end
  // withdrawn, outside quarantine and without an AER report, and every timed
  // read must still end with a timeout, in quarantine.

  task automatic drop_in_timeouts();
    int     timed    [TIMED_READS];
    int     dropped  [2 * TIMED_READS];
    int     completed[TIMED_READS];
    longint taken_at;
    longint burst_at;
    int     behind_timeout;
    int     behind_hold;
    bit     watching;

    for (int r = 0; r < TIMED_READS; r++) grant(CPL_CLIENT_QMGR, VF_FUNC, timed[r]);
    for (int r = 0; r < 2 * TIMED_READS; r++) grant(CPL_CLIENT_DMA_TX, VF_FUNC, dropped[r]);
    for (int r = 0; r < TIMED_READS; r++) grant(CPL_CLIENT_XLATE, VF_FUNC, completed[r]);

    // Timed reads, then the completed ones half a timeout later
    for (int r = 0; r < TIMED_READS; r++) notify(1'b1, timed[r], 1'b0, 0, taken_at);
    wait_cycles(timeout_cycles / 2);
    for (int r = 0; r < TIMED_READS; r++) notify(1'b1, completed[r], 1'b0, 0, taken_at);

    // Half the drops before the burst
    for (int r = 0; r < TIMED_READS; r++) notify(1'b0, 0, 1'b1, dropped[r], taken_at);

    behind_timeout = 0;
    behind_hold    = 0;
    watching       = 1'b1;
    fork
      while (watching) begin
        @(posedge clk);
        if (dut.deferred_tags != '0 && dut.sweep_take) behind_timeout++;
        if (dut.deferred_tags != '0 && !dut.sweep_take && dut.finish_hold_q) behind_hold++;
      end
    join_none

    // The rest from the first timeout on, a drop and a completion together,
    // at one and two cycle gaps so that both phases of the sweep are met
    while (done_count[timed[0]] == 0) @(posedge clk);
    burst_at = cycle;
    for (int r = 0; r < TIMED_READS; r++) begin
      @(posedge clk);
      #1;
      drop_valid          = 1'b1;
      drop_tag            = TAG_W'(dropped[TIMED_READS+r]);
      cpl_valid           = 1'b1;
      cpl_beat            = '0;
      cpl_beat.sop        = 1'b1;
      cpl_beat.eop        = 1'b1;
      cpl_beat.eop_dw     = 4'd4;
      cpl_beat.data[95:0] = {$urandom(), $urandom(), $urandom()};
      cpl_hdr             = '0;
      cpl_hdr.tag         = TAG_W'(completed[r]);
      cpl_hdr.status      = CPL_SC;
      cpl_hdr.byte_count  = 12'd8;
      cpl_hdr.lower_addr  = 7'h08;
      cpl_hdr.length_dw   = 10'd2;
      @(posedge clk);
      #1;
      drop_valid = 1'b0;
      cpl_valid  = 1'b0;
      wait_cycles(r % 2);
    end
    wait_cycles(SWEEP_BOUND);
    watching = 1'b0;

    for (int r = 0; r < TIMED_READS; r++) begin
      expect_equal(done_count[timed[r]], 1, $sformatf("done events of timed tag %0d", timed[r]));
      checks++;
      if (done_status[timed[r]] != RD_TIMEOUT) begin
        fail($sformatf("timed tag %0d ended %s", timed[r], done_status[timed[r]].name()));
      end
      checks++;
      if (!dut.quarantine_q[timed[r]]) fail($sformatf("timed tag %0d not in quarantine", timed[r]));
      expect_equal(done_count[completed[r]], 1, $sformatf("done events of tag %0d", completed[r]));
      checks++;
      if (done_status[completed[r]] != RD_OK) begin
        fail($sformatf("completed tag %0d ended %s", completed[r], done_status[completed[r]].name()));
      end
    end
    for (int r = 0; r < 2 * TIMED_READS; r++) begin
      expect_equal(done_count[dropped[r]], 1, $sformatf("done events of dropped tag %0d", dropped[r]));
      checks++;
      if (done_status[dropped[r]] != RD_WITHDRAWN) begin
        fail($sformatf("dropped tag %0d ended %s", dropped[r], done_status[dropped[r]].name()));
      end
      checks++;
      if (dut.quarantine_q[dropped[r]]) fail($sformatf("dropped tag %0d in quarantine", dropped[r]));
    end
    expect_equal(timeouts_logged, TIMED_READS, "timeouts logged");
    expect_equal(unexpected_logged + other_logged, 0, "other AER events");
    checks++;
    if (outstanding[VF_FUNC] !== 1'b0) fail("reads still counted outstanding");
    checks++;
    if (behind_timeout == 0 || behind_hold == 0) begin
      fail($sformatf("withdrawn finishes behind a timeout %0d cycles, behind a held finish %0d",
                     behind_timeout, behind_hold));
    end
    $display("drop_in_timeouts: burst at cycle %0d, withdrawn finishes behind a timeout %0d cycles,",
             burst_at, behind_timeout, " behind a held finish %0d cycles", behind_hold);

    // Released, the dropped tags return to the pool and the timed ones stay
    // in quarantine
    for (int r = 0; r < 2 * TIMED_READS; r++) release_tag_of(CPL_CLIENT_DMA_TX, dropped[r]);
    for (int r = 0; r < TIMED_READS; r++) release_tag_of(CPL_CLIENT_QMGR, timed[r]);
    wait_cycles(REUSE_BOUND);
    for (int r = 0; r < 2 * TIMED_READS; r++) begin
      checks++;
      if (!dut.tag_free_q[dropped[r]]) fail($sformatf("released dropped tag %0d not free", dropped[r]));
    end
    for (int r = 0; r < TIMED_READS; r++) begin
      checks++;
      if (dut.tag_free_q[timed[r]]) fail($sformatf("timed tag %0d free inside its quarantine", timed[r]));
    end
  endtask

  // ===========================================================================
  // A PF reset frees a read that has not left. Egress sends no notice of it
  // afterwards, which the checker asserts. A dropped read whose finish is
  // still on its tag at the reset gets no done event, and one that finished
  // before it ended withdrawn. Neither is put in quarantine.
  // ===========================================================================

  task automatic reset_unsent();
    int tag;
    grant(CPL_CLIENT_QMGR, VF_FUNC, tag);
    wait_cycles(20);
    @(posedge clk);
    #1;
    cfg_func_ctrl.reset_req[PF_FUNC] = 1'b1;
    @(posedge clk);
    #1;
    cfg_func_ctrl.reset_req[PF_FUNC] = 1'b0;
    write_timeout(timeout_cycles);
    wait_cycles(2 * NUM_TAGS + 36);
    checks++;
    if (dut.tag_free_q != '1 || dut.quarantine_q != '0) begin
      fail($sformatf("tags in use %h, in quarantine %h after a PF reset of an unsent read",
                     ~dut.tag_free_q, dut.quarantine_q));
    end
    expect_equal(done_count[tag], 0, "done events of the reset read");
    expect_equal(timeouts_logged + unexpected_logged + other_logged, 0, "AER events");

    // Drops at 0 to 5 cycles before a PF reset
    begin
      int     cut_off;
      int     finished;
      longint dropped_at;
      cut_off  = 0;
      finished = 0;
      for (int gap = 0; gap < 6; gap++) begin
        grant(CPL_CLIENT_QMGR, VF_FUNC, tag);
        wait_cycles(20);
        notify(1'b0, 0, 1'b1, tag, dropped_at);
        wait_cycles(gap);
        @(posedge clk);
        #1;
        cfg_func_ctrl.reset_req[PF_FUNC] = 1'b1;
        @(posedge clk);
        #1;
        cfg_func_ctrl.reset_req[PF_FUNC] = 1'b0;
        write_timeout(timeout_cycles);
        wait_cycles(2 * NUM_TAGS + 36);
        checks++;
        if (done_count[tag] > 1) fail($sformatf("tag %0d: %0d done events", tag, done_count[tag]));
        if (done_count[tag] == 0) begin
          cut_off++;
        end else begin
          finished++;
          checks++;
          if (done_status[tag] != RD_WITHDRAWN) begin
            fail($sformatf("tag %0d dropped %0d cycles before a PF reset ended %s", tag, gap,
                           done_status[tag].name()));
          end
        end
        checks++;
        if (dut.tag_free_q != '1 || dut.quarantine_q != '0) begin
          fail($sformatf("tags in use %h, in quarantine %h after a drop and a PF reset",
                         ~dut.tag_free_q, dut.quarantine_q));
        end
      end
      checks++;
      if (cut_off == 0 || finished == 0) begin
        fail($sformatf("of the drops before a PF reset %0d finished and %0d were cut off",
                       finished, cut_off));
      end
      $display("reset_unsent: of the drops before a PF reset %0d finished and %0d were cut off",
               finished, cut_off);
    end
    expect_equal(timeouts_logged + unexpected_logged + other_logged, 0, "AER events after the drops");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    errors            = 0;
    checks            = 0;
    cycle             = 0;
    timeouts_logged   = 0;
    unexpected_logged = 0;
    other_logged      = 0;
    timeout_cycles    = 600;
    void'($value$plusargs("TIMEOUT=%d", timeout_cycles));
    foreach (done_count[t]) begin
      done_count[t] = 0;
      done_at[t]    = 0;
    end
    cpl_valid  = 1'b0;
    cpl_beat   = '0;
    cpl_hdr    = '0;
    sent_valid = 1'b0;
    sent_tag   = '0;
    drop_valid = 1'b0;
    drop_tag   = '0;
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
    write_timeout(timeout_cycles);

    if ($test$plusargs("UNSENT_NO_TIMEOUT")) unsent_no_timeout();
    if ($test$plusargs("SENT_TIMEOUT")) sent_timeout();
    if ($test$plusargs("DROP_DONE")) drop_done();
    if ($test$plusargs("UNSENT_UNEXPECTED")) unsent_unexpected();
    if ($test$plusargs("DROP_SENT_SAME")) drop_sent_same();
    if ($test$plusargs("RESET_UNSENT")) reset_unsent();
    if ($test$plusargs("DROP_IN_TIMEOUTS")) drop_in_timeouts();

    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
