// =============================================================================
// tb_hep_xlate_protocol.svh : resets and protocol rule scenarios
// =============================================================================

// Acknowledge bounds of a function reset in this unit. A raise that waited
// for the scrub would take up to a sweep pass, so these show that none did.
localparam int VF_RESET_ACK_MAX = 32;
localparam int PF_RESET_ACK_MAX = 400;

// Longest scrub pass under any lookup load, from the specification, section
// Pinning and invalidation
localparam int SWEEP_PASS_MAX = 1800;

longint sweep_run;
longint sweep_run_max;
int     sweep_passes;
bit     background_on;

always @(posedge clk) begin
  if (!rst_n || !dut.u_pipe.u_gen.sweep_q) begin
    if (rst_n && sweep_run != 0) sweep_passes++;
    sweep_run <= 0;
  end else begin
    sweep_run <= sweep_run + 1;
    if (sweep_run + 1 > sweep_run_max) sweep_run_max <= sweep_run + 1;
  end
end

// Lookups of functions 2 to 4 offered by every client while background_on
task automatic background_lookups();
  while (background_on) begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      if (queue_of[c].size() < 4) begin
        lookup_item item;
        int         func;
        func = 2 + $urandom_range(2);
        item = make(c, func, random_in_page(func), $urandom_range(1), $urandom_range(9) != 0,
                    $urandom_range(12));
        issue(item);
      end
    end
    @(posedge clk);
  end
endtask

// Runs the four reset steps for a set of functions and returns the cycles
// from the reset request to its acknowledge
task automatic reset_funcs(logic [NUM_FUNC-1:0] funcs, output int took);
  int waited;
  cfg_func_ctrl.quiesce_req |= funcs;
  waited = 0;
  while (((quiesce_ack & funcs) != funcs) && waited < 2048) begin
    @(posedge clk);
    waited++;
  end
  expect_true((quiesce_ack & funcs) == funcs, "quiesce acknowledged");
  cfg_func_ctrl.quiesced |= funcs;
  waited = 0;
  while (waited < 5000) begin
    bit busy;
    busy = 1'b0;
    foreach (tag_state[t]) if (tag_state[t] != TAG_FREE && funcs[tag_func[t]]) busy = 1'b1;
    if (!busy) break;
    @(posedge clk);
    waited++;
  end
  cfg_func_ctrl.reset_req |= funcs;
  took = 0;
  while (((reset_ack & funcs) != funcs) && took < 2048) begin
    @(posedge clk);
    took++;
  end
  expect_true((reset_ack & funcs) == funcs, "reset acknowledged within 2048 cycles");
  cfg_func_ctrl.quiesce_req &= ~funcs;
  cfg_func_ctrl.quiesced &= ~funcs;
  cfg_func_ctrl.reset_req &= ~funcs;
  @(posedge clk);
endtask

// Maps the 4 KB pages of function 1 to a new place, as a host may after a
// reset of the function, so that an entry that survived would translate to
// the old place
task automatic remap_func1(int round);
  for (int k = 0; k < 24; k++) begin
    host.map(1, 64'h0000_0000_0010_0000 + 64'(k) * SIZE_4K * 7, 1,
             PHYS_BASE + 64'h100_0000 * (round + 1) + 64'(k) * SIZE_4K, 1'b1, 1'b1);
  end
endtask

// ===========================================================================
// Back-to-back resets of one function and two PF resets
// ===========================================================================

task automatic test_reset_burst();
  int         took;
  int         took_max;
  lookup_item item;
  build_tables();
  background_on = 1'b1;
  fork
    background_lookups();
  join_none

  // 100 resets of VF 1 under lookups of the other functions. After each
  // reset its pages move, and lookups of VF 1 must find the new place.
  took_max = 0;
  for (int round = 0; round < 100; round++) begin
    reset_funcs(NUM_FUNC'(1) << 1, took);
    if (took > took_max) took_max = took;
    expect_true(took <= VF_RESET_ACK_MAX, $sformatf(
                "reset %0d of VF 1 acknowledged after %0d cycles", round, took));
    remap_func1(round);
    if (round % 4 == 0) begin
      for (int k = 0; k < 3; k++) begin
        lookup($urandom_range(NUM_XL_CLIENTS - 1), 1,
               64'h0000_0000_0010_0000 + 64'($urandom_range(23)) * SIZE_4K * 7 + 64'h88, 1'b1,
               item);
      end
    end
  end
  $display("100 resets of VF 1: slowest acknowledge %0d cycles", took_max);

  // Two PF resets in a row
  background_on = 1'b0;
  settle();
  reset_funcs('1, took);
  expect_true(took <= PF_RESET_ACK_MAX, $sformatf("first PF reset took %0d cycles", took));
  reset_funcs('1, took);
  expect_true(took <= PF_RESET_ACK_MAX, $sformatf("second PF reset took %0d cycles", took));

  // Settings are cleared. New tables of VF 1 give new translations.
  setup_func(1, 3);
  host.map(1, 64'h7000, 1, PHYS_BASE + 64'h9_9000, 1'b1, 1'b1);
  lookup(0, 1, 64'h7010, 1'b0, item);
  expect_true(item.rsp.status == XL_OK && item.rsp.phys_addr == PHYS_BASE + 64'h9_9010,
              "translation after two PF resets");
  wait_cycles(2 * SWEEP_PASS_MAX);
  $display("%0d scrub passes, longest %0d cycles", sweep_passes, sweep_run_max);
  expect_true(sweep_passes > 0, "no scrub pass measured");
  expect_true(sweep_run_max <= SWEEP_PASS_MAX, $sformatf(
              "scrub pass of %0d cycles, bound %0d", sweep_run_max, SWEEP_PASS_MAX));
endtask

// ===========================================================================
// Read issued under a pin after the snapshot (rules X3, X4)
// ===========================================================================

// A TX context holds its pin while a read issued after the command took
// effect is still in flight. The record waits for the release that follows
// the read's last completion.
task automatic test_late_read();
  lookup_item        item;
  lookup_item        again;
  bit         [31:0] cookie;
  longint            at;
  longint            released_at;
  setup_func(2, 2);
  host.map(2, 64'h3000, 1, PHYS_BASE, 1'b1, 1'b1);
  for (int n = 0; n < 4; n++) begin
    item                = make(XL_CLIENT_DMA_TX, 2, 64'h3100, 1'b0, 1'b1);
    item.manual_release = 1'b1;
    issue(item);
    wait_done(item);
    expect_true(item.rsp.status == XL_OK, "TX pin taken");
    host.map(2, 64'h3000, 1, PHYS_BASE + 64'h10_0000 * (n + 1), 1'b1, 1'b1);
    invalidate(2, 0, 64'h3000, 0, cookie);
    // The read goes out after the snapshot and completes 300 to 600 cycles
    // later, and only then is the pin released
    wait_cycles(50 + 100 * n);
    expect_true(record_index(cookie) < 0, "record before the read under the pin completed");
    wait_cycles(300);
    expect_true(record_index(cookie) < 0, "record while the read under the pin is in flight");
    released_at = cycle;
    release_pin(item);
    wait_record(cookie, INVAL_LIMIT + 50, at);
    expect_true(at > released_at && at - released_at <= INVAL_LIMIT,
                "record within its bound after the release");
    lookup(XL_CLIENT_DMA_TX, 2, 64'h3100, 1'b0, again);
    expect_true(again.rsp.phys_addr == PHYS_BASE + 64'h10_0000 * (n + 1) + 64'h100,
                "new mapping after the record");
  end
endtask

// ===========================================================================
// Pin published with its hit (rule X1) and kill seen by the next lookup (X2)
// ===========================================================================

// A pinning lookup and a page command on the same page are sent at offsets
// from 8 cycles before to 8 after each other. A lookup that got the old
// translation holds a pin that the record must wait for, and a lookup that
// entered the pipeline after the command must get the new one.
longint inval_s0_cycle;
longint client_s0_cycle[NUM_XL_CLIENTS][NUM_CTX];

always @(posedge clk) begin
  if (rst_n && dut.u_pipe.u_issue.take_inval) inval_s0_cycle <= cycle;
  for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
    if (rst_n && dut.u_pipe.held_take[c]) begin
      client_s0_cycle[c][dut.u_pipe.held_req[c].ctx] <= cycle;
    end
  end
end

task automatic test_publish_race();
  bit [63:0] old_phys;
  bit [63:0] new_phys;
  bit [63:0] page;
  int        old_seen;
  int        behind_seen;
  setup_func(3, 1);
  old_seen    = 0;
  behind_seen = 0;
  for (int offset = -8; offset <= 8; offset++) begin
    lookup_item        warm;
    lookup_item        racer     [NUM_XL_CLIENTS];
    longint            entered   [NUM_XL_CLIENTS];
    bit         [31:0] cookie;
    longint            at;
    longint            last_release;
    old_phys = PHYS_BASE + 64'h1000 * 64'(offset + 16);
    new_phys = PHYS_BASE + 64'h80_0000 + 64'h1000 * 64'(offset + 16);
    page     = 64'h1_0000 + 64'h1000 * 64'(offset + 8);
    host.map(3, page, 1, old_phys, 1'b1, 1'b1);
    lookup(0, 3, page, 1'b0, warm);
    host.map(3, page, 1, new_phys, 1'b1, 1'b1);
    inval_s0_cycle = -1;
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        invalidate(3, 0, page, 0, cookie);
      end
      begin
        // INV_RECORD is the fourth register write, about eight cycles on
        if (offset < 0) wait_cycles(-offset);
        wait_cycles(8);
        for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
          racer[c]                = make(c, 3, page + 64'h40, 1'b1, 1'b1);
          racer[c].manual_release = 1'b1;
          racer[c].check          = 1'b0;
          issue(racer[c]);
        end
      end
    join
    foreach (racer[c]) wait_done(racer[c]);
    wait_cycles(120);
    last_release = cycle;
    foreach (racer[c]) begin
      entered[c] = client_s0_cycle[c][racer[c].rsp.ctx];
      expect_true(racer[c].rsp.status == XL_OK, $sformatf(
                  "offset %0d: racing lookup status %s", offset, racer[c].rsp.status.name()));
      expect_true((racer[c].rsp.phys_addr == old_phys + 64'h40) ||
                  (racer[c].rsp.phys_addr == new_phys + 64'h40), "racing lookup address");
      if ((inval_s0_cycle >= 0) && (entered[c] > inval_s0_cycle)) begin
        behind_seen++;
        expect_true(racer[c].rsp.phys_addr == new_phys + 64'h40, $sformatf(
                    "offset %0d: lookup behind the command hit the killed entry", offset));
      end
      if (racer[c].rsp.phys_addr == old_phys + 64'h40) begin
        old_seen++;
        expect_true(record_index(cookie) < 0, $sformatf(
                    "offset %0d: record while an old translation is pinned", offset));
      end
      release_pin(racer[c]);
      wait_cycles(3);
    end
    wait_record(cookie, INVAL_LIMIT + 50, at);
  end
  $display("%0d racing lookups got the old translation, %0d entered behind the command", old_seen,
           behind_seen);
  expect_true(old_seen > 0 && behind_seen > 0, "the race window was not reached from both sides");
endtask

// ===========================================================================
// Walk kept against commands on other pages (rule X6)
// ===========================================================================

// P0 and P1 share a 2 MB page. While the walk for P1 waits on a slow host,
// single-page commands on P0 arrive every 30 cycles. The walk must not be
// restarted and must finish in about one read time.
task automatic test_walk_starve();
  lookup_item        item;
  bit         [31:0] cookie;
  longint            start;
  bit         [63:0] p0;
  bit         [63:0] p1;
  latency_min     = 800;
  latency_max     = 900;
  sample_at_issue = 1'b1;
  setup_func(4, 2);
  p0 = 64'h0040_0000;
  p1 = 64'h0040_7000;
  host.map(4, p0, 1, PHYS_BASE + 64'h1_0000, 1'b1, 1'b1);
  host.map(4, p1, 1, PHYS_BASE + 64'h2_0000, 1'b1, 1'b1);
  for (int n = 0; n < 3; n++) begin
    int reads_before;
    reads_before = reads_of_addr.exists(leaf_addr(4, p1, 1)) ? reads_of_addr[leaf_addr(4, p1, 1)] : 0;
    start = cycle;
    item  = make(n % NUM_XL_CLIENTS, 4, p1 + 64'h20, 1'b0, 1'b1);
    issue(item);
    while (!item.done) begin
      wait_cycles(30);
      if (!item.done) invalidate(4, 0, p0, 0, cookie);
    end
    expect_true(reads_of_addr[leaf_addr(4, p1, 1)] == reads_before + 1,
                "walk restarted by a command on another page");
    expect_true(cycle - start < 3 * latency_max + 400, "walk starved by commands on another page");
    // Flush P1 so that the next round walks again
    invalidate(4, 0, p1, 0, cookie);
    settle();
  end
endtask

// ===========================================================================
// Timed-out walk read and its tag (rule X9)
// ===========================================================================

// A walk read times out and gives a table read error. Its tag comes back to
// the pool and serves the next walk, which must get its own data.
task automatic test_timeout_tag();
  lookup_item item;
  bit [63:0]  addr;
  setup_func(2, 1);
  host.map(2, 64'h4000, 1, PHYS_BASE + 64'h4000, 1'b1, 1'b1);
  host.map(2, 64'h5000, 1, PHYS_BASE + 64'h5000, 1'b1, 1'b1);
  addr               = leaf_addr(2, 64'h4000, 1);
  inject[addr]      = RD_TIMEOUT;
  inject_once[addr] = 1'b1;
  item              = make(0, 2, 64'h4010, 1'b0, 1'b1);
  item.check        = 1'b0;
  issue(item);
  wait_done(item);
  expect_true(item.rsp.status == XL_READ_ERROR, "timed-out walk read is a table read error");
  for (int n = 0; n < 8; n++) begin
    lookup(n % NUM_XL_CLIENTS, 2, (n % 2) ? 64'h5018 : 64'h4018, 1'b0, item);
    expect_true(item.rsp.status == XL_OK, "walk after a timed-out read");
    expect_true(item.rsp.phys_addr == PHYS_BASE + ((n % 2) ? 64'h5018 : 64'h4018),
                "walk after a timed-out read got its own data");
  end
endtask

// ===========================================================================
// Walk overtaken by a command on another page of its large page (rule X6)
// ===========================================================================

// P0 and P1 lie in one 2 MB page and hash to one IOTLB set. The walk for P1
// reads the 2 MB leaf, then the host splits the page to move P0 and
// invalidates P0 before the walk completes. The walk may fill only a 4 KB
// entry for P1, so that P0 walks again and finds its new place.
task automatic test_uncovered_fill();
  lookup_item        item;
  lookup_item        check_p0;
  bit         [31:0] cookie;
  longint            at;
  bit         [63:0] region;
  bit         [63:0] p0;
  bit         [63:0] p1;
  latency_min     = 600;
  latency_max     = 700;
  sample_at_issue = 1'b1;
  setup_func(2, 2);
  for (int n = 0; n < 3; n++) begin
    region = 64'h0080_0000 + 64'(n) * SIZE_2M;
    p0     = region;
    p1     = region + 64'h10_1000;
    expect_true(hep_xlate_pkg::set_hash(2, p0[38:12]) == hep_xlate_pkg::set_hash(2, p1[38:12]),
                "P0 and P1 share a set");
    host.map(2, region, 2, PHYS_BASE + 64'(n) * SIZE_2M, 1'b1, 1'b1);
    item = make(n % NUM_XL_CLIENTS, 2, p1 + 64'h30, 1'b0, 1'b1);
    issue(item);
    wait_cycles(150);
    expect_true(!item.done, "walk of P1 still reading");
    host.map(2, p0, 1, PHYS_BASE + 64'h40_0000 + 64'(n) * SIZE_4K, 1'b1, 1'b1);
    invalidate(2, 0, p0, 0, cookie);
    wait_done(item);
    expect_true(item.rsp.status == XL_OK && item.rsp.page_size == PAGE_4K,
                "overtaken walk fills a 4 KB entry");
    wait_record(cookie, 4 * latency_max, at);
    lookup((n + 1) % NUM_XL_CLIENTS, 2, p0 + 64'h30, 1'b0, check_p0);
    expect_true(check_p0.rsp.phys_addr == PHYS_BASE + 64'h40_0030 + 64'(n) * SIZE_4K,
                "P0 finds its new place after the record");
  end
endtask

// ===========================================================================
// Pinning lookup joined to a prefetch's walk that fails
// ===========================================================================

// A prefetch of function 2 starts the walk of a page whose walk fails, and a
// pinning lookup of the page follows it by 0 to 470 cycles, so that it joins
// the walk at each point up to its end or walks again after it. Function 1
// runs the same pair on its own pages and is reset at a random point of each
// round. A lookup that the reset refuses answers VF disabled without a
// record, and every other failed lookup must write its record, which the
// response checks match in order.
task automatic test_join_fault();
  int joined;
  int walked_again;
  int refused;
  latency_min = 200;
  latency_max = 300;
  setup_func(1, 1);
  setup_func(2, 1);
  joined       = 0;
  walked_again = 0;
  refused      = 0;
  for (int round = 0; round < 48; round++) begin
    bit         [63:0] page1;
    bit         [63:0] page2;
    lookup_item        prefetch1;
    lookup_item        prefetch2;
    lookup_item        pinned1;
    lookup_item        pinned2;
    int                took;
    int                reads_before;
    bit         [63:0] leaf;
    page1 = 64'h0004_0000 + 64'(round) * SIZE_4K;
    page2 = 64'h0010_0000 + 64'(round) * SIZE_4K;

    // Not present, table read error or permission on function 2
    case (round % 3)
      0: host.unmap(2, page2, 1);
      1: begin
        host.map(2, page2, 1, PHYS_BASE + 64'(round) * SIZE_4K, 1'b1, 1'b1);
        inject[leaf_addr(2, page2, 1)]      = RD_UR;
        inject_once[leaf_addr(2, page2, 1)] = 1'b0;
      end
      default: host.map(2, page2, 1, PHYS_BASE + 64'(round) * SIZE_4K, 1'b1, 1'b0);
    endcase
    if (round % 2 == 0) host.map(1, page1, 1, PHYS_BASE + 64'h10_0000, 1'b1, 1'b1);
    leaf         = leaf_addr(2, page2, 1);
    reads_before = reads_of_addr.exists(leaf) ? reads_of_addr[leaf] : 0;

    prefetch2 = make(XL_CLIENT_QMGR, 2, page2, 1'b1, 1'b0);
    prefetch1 = make(XL_CLIENT_QMGR, 1, page1, 1'b1, 1'b0);
    issue(prefetch2);
    issue(prefetch1);
    wait_cycles(10 * round);
    pinned2 = make(XL_CLIENT_DMA_TX, 2, page2 + 64'h80, 1'b1, 1'b1);
    pinned1 = make(XL_CLIENT_DMA_RX, 1, page1 + 64'h80, 1'b1, 1'b1);
    pinned1.check = 1'b0;
    issue(pinned2);
    issue(pinned1);
    fork
      begin
        wait_cycles($urandom_range(400));
        reset_funcs(NUM_FUNC'(1) << 1, took);
      end
      wait_done(pinned2);
    join
    wait_done(pinned1);
    expect_true(pinned2.rsp.status != XL_OK, $sformatf(
                "round %0d: joined lookup of a failing walk answered OK", round));
    expect_true(pinned1.rsp.status == XL_VF_DISABLED ||
                pinned1.rsp.status == ((round % 2 == 0) ? XL_OK : XL_NOT_PRESENT), $sformatf(
                "round %0d: lookup of the function in reset answered %s", round,
                pinned1.rsp.status.name()));
    if (pinned1.rsp.status == XL_VF_DISABLED) refused++;
    // Faults are not cached, so one read of the leaf means the lookup joined
    if (reads_of_addr[leaf] == reads_before + 1) joined++;
    else walked_again++;
    inject.delete(leaf);
    inject_once.delete(leaf);
    settle();
  end
  $display("join_fault: %0d lookups joined the prefetch's walk, %0d walked again, %0d refused by the reset",
           joined, walked_again, refused);
  expect_true(joined > 0 && walked_again > 0, "the join window was not covered from both sides");
  expect_true(refused > 0 && refused < 48, "the reset was not met from both sides");
endtask

// ===========================================================================
// Prefetch of another function pushed as a quiesce starts
// ===========================================================================

// Every walker reads for function 1 and more of its prefetches are queued.
// A prefetch of function 2 is queued at offsets around the start of function
// 1's quiesce, which discards the queued prefetches of function 1. The
// prefetch of function 2 must stay queued at every offset, in particular when
// it is pushed in the very cycle that the queue sees the quiesce, and walk
// once a walker is free.
longint quiesce_start_cycle;
longint other_push_cycle;
logic   quiesce1_seen_q;

always @(posedge clk) begin
  quiesce1_seen_q <= dut.cfg_func_ctrl_q.quiesce_req[1];
  if (rst_n && dut.cfg_func_ctrl_q.quiesce_req[1] && !quiesce1_seen_q) begin
    quiesce_start_cycle <= cycle;
  end
  if (rst_n && dut.u_walk.u_waiters.u_prefetch.waiters_prefetch_push &&
      (dut.u_walk.u_waiters.u_prefetch.waiters_prefetch_func == 2)) begin
    other_push_cycle <= cycle;
  end
end

task automatic test_prefetch_other();
  localparam int Rounds = 13;
  localparam int Busy = WALKERS + 4;
  int same_cycle;
  int next_cycle;
  latency_min = 500;
  latency_max = 500;
  setup_func(1, 1);
  setup_func(2, 1);
  same_cycle = 0;
  next_cycle = 0;
  for (int round = 0; round < Rounds; round++) begin
    bit         [63:0] other_page;
    lookup_item        other;
    lookup_item        item;
    int                took;
    bit         [63:0] leaf;
    other_page = 64'h0010_0000 + 64'(round) * SIZE_4K;
    host.map(2, other_page, 1, PHYS_BASE + 64'h8_0000 + 64'(round) * SIZE_4K, 1'b1, 1'b1);
    for (int k = 0; k < Busy; k++) begin
      bit [63:0] page;
      page = 64'(round * Busy + k) * SIZE_4K;
      host.map(1, page, 1, PHYS_BASE + page, 1'b1, 1'b1);
      issue(make(XL_CLIENT_QMGR, 1, page, 1'b0, 1'b0));
    end
    while (queue_of[XL_CLIENT_QMGR].size() != 0) @(posedge clk);
    wait_cycles(40);

    // The prefetch of function 2 is taken, then function 1 quiesces
    other_push_cycle = -1;
    other = make(XL_CLIENT_QMGR, 2, other_page, 1'b0, 1'b0);
    issue(other);
    wait_done(other);
    wait_cycles(round);
    reset_funcs(NUM_FUNC'(1) << 1, took);
    if (other_push_cycle == quiesce_start_cycle) same_cycle++;
    if (other_push_cycle == quiesce_start_cycle + 1) next_cycle++;

    // It walks once the walkers of function 1 are free
    leaf = leaf_addr(2, other_page, 1);
    wait_cycles(3 * latency_max);
    expect_true(reads_of_addr.exists(leaf) && reads_of_addr[leaf] == 1, $sformatf(
                "round %0d: prefetch of function 2 pushed %0d cycles from the quiesce start was lost",
                round, other_push_cycle - quiesce_start_cycle));
    for (int k = WALKERS; k < Busy; k++) begin
      expect_true(!reads_of_addr.exists(leaf_addr(1, 64'(round * Busy + k) * SIZE_4K, 1)),
                  $sformatf("round %0d: queued prefetch %0d of function 1 walked after its quiesce",
                            round, k));
    end
    lookup(0, 2, other_page + 64'h18, 1'b0, item);
    expect_true(item.rsp.status == XL_OK && reads_of_addr.exists(leaf) && reads_of_addr[leaf] == 1,
                "pinning lookup hits the prefetched entry");
    settle();
  end
  $display("prefetch_other: pushed in the cycle the quiesce starts in %0d rounds, one cycle later in %0d",
           same_cycle, next_cycle);
  expect_true(same_cycle > 0 && next_cycle > 0, "the cycles of the quiesce start were not reached");
endtask

// ===========================================================================
// Freed walker taken by a pinning lookup ahead of a new prefetch
// ===========================================================================

// Sixteen walks of function 3 hold every walker, the first of them ending
// well before the others. A pinning lookup misses and waits for a walker.
// A prefetch of another page is sent at offsets around the end of the first
// walk, so that in some rounds it reaches the attach stage in the very cycle
// that the walker frees. The pinning lookup must always walk first.
int freed_to_prefetch;

always @(posedge clk) begin
  if (rst_n && dut.u_walk.u_waiters.attach_b_valid_q && !dut.u_walk.u_waiters.attach_b_pin_q &&
      dut.u_walk.u_waiters.attach_idle && dut.u_walk.u_waiters.pin_waiting_q) begin
    freed_to_prefetch <= freed_to_prefetch + 1;
  end
end

task automatic test_walker_order();
  localparam int Rounds = 25;
  int raced;
  latency_min = 400;
  latency_max = 400;
  setup_func(3, 1);
  raced = 0;
  for (int round = 0; round < Rounds; round++) begin
    bit         [63:0] base;
    bit         [63:0] pinned_page;
    bit         [63:0] prefetch_page;
    bit         [63:0] first_leaf;
    lookup_item        first;
    lookup_item        pinned;
    lookup_item        prefetch;
    longint            due;
    int                seen_before;
    base          = 64'(round * (WALKERS + 2)) * SIZE_4K;
    pinned_page   = base + 64'(WALKERS) * SIZE_4K;
    prefetch_page = base + 64'(WALKERS + 1) * SIZE_4K;
    for (int k = 0; k < WALKERS + 2; k++) begin
      host.map(3, base + 64'(k) * SIZE_4K, 1, PHYS_BASE + base + 64'(k) * SIZE_4K, 1'b1, 1'b1);
    end

    // The first walk, then the other fifteen
    first_leaf = leaf_addr(3, base, 1);
    first      = make(0, 3, base + 64'h10, 1'b0, 1'b1);
    issue(first);
    while (!first_read_of.exists(first_leaf)) @(posedge clk);
    due = -1;
    foreach (pending_reads[k]) if (pending_reads[k].addr == first_leaf) due = pending_reads[k].due;
    wait_cycles(150);
    for (int k = 1; k < WALKERS; k++) begin
      issue(make(k % 2, 3, base + 64'(k) * SIZE_4K + 64'h10, 1'b0, 1'b1));
    end
    wait_cycles(60);
    pinned = make(1, 3, pinned_page + 64'h20, 1'b0, 1'b1);
    issue(pinned);

    // The prefetch arrives around the end of the first walk
    while (cycle < due - 18 + round) @(posedge clk);
    seen_before = freed_to_prefetch;
    prefetch    = make(XL_CLIENT_QMGR, 3, prefetch_page + 64'h30, 1'b0, 1'b0);
    issue(prefetch);
    wait_done(pinned);
    wait_cycles(3 * latency_max);
    if (freed_to_prefetch != seen_before) raced++;
    expect_true(first_read_of.exists(leaf_addr(3, pinned_page, 1)) &&
                first_read_of.exists(leaf_addr(3, prefetch_page, 1)) &&
                first_read_of[leaf_addr(3, pinned_page, 1)] <
                first_read_of[leaf_addr(3, prefetch_page, 1)], $sformatf(
                "round %0d: the prefetch walked before the waiting pinning lookup", round));
    settle();
  end
  $display("walker_order: a walker freed as the prefetch reached the attach stage in %0d rounds",
           raced);
  expect_true(raced > 0, "the prefetch never met a freed walker");
endtask

// ===========================================================================
// Walker cap of functions stalled on their host
// ===========================================================================

// The table reads of functions 1 to 4 take 10 us (4,500 cycles), and each
// sends pinning lookups and prefetches of many pages. With the cap register
// at 2, each may hold at most 2 walkers, so that function 5, whose reads are
// fast, still walks while they wait. The plusarg +walker_cap=N writes N
// instead, and the checks stay at 2, so that a run at 16 shows them fail.
int walkers_max[NUM_FUNC];
int stalled_walkers_max;

always @(posedge clk) begin
  if (rst_n) begin
    int count[NUM_FUNC];
    int stalled;
    foreach (count[f]) count[f] = 0;
    for (int w = 0; w < WALKERS; w++) begin
      if (!dut.u_walk.walker_idle[w]) count[dut.u_walk.walker_func[w]]++;
    end
    stalled = 0;
    foreach (count[f]) begin
      if (count[f] > walkers_max[f]) walkers_max[f] = count[f];
      if (f >= 1 && f <= 4) stalled += count[f];
    end
    if (stalled > stalled_walkers_max) stalled_walkers_max = stalled;
  end
end

task automatic test_walker_cap();
  localparam int Stall = 4500;
  localparam int Cap = 2;
  lookup_item  fast[$];
  longint      start;
  logic [63:0] value;
  int          written;

  // Reset value and stored range
  reg_read(PF_XLATE_BASE + 20'h8, value);
  expect_true(value == 64'(WALKERS), $sformatf("cap register reset value %0d", value));
  reg_write(PF_XLATE_BASE + 20'h8, 64'd0);
  reg_read(PF_XLATE_BASE + 20'h8, value);
  expect_true(value == 64'd1, $sformatf("cap of 0 read back as %0d", value));
  reg_write(PF_XLATE_BASE + 20'h8, 64'd31);
  reg_read(PF_XLATE_BASE + 20'h8, value);
  expect_true(value == 64'(WALKERS), $sformatf("cap of 31 read back as %0d", value));
  reg_read(PF_XLATE_BASE, value);
  expect_true(value == 64'd0, $sformatf("reserved word next to the cap reads %0h", value));

  written = Cap;
  void'($value$plusargs("walker_cap=%d", written));
  reg_write(PF_XLATE_BASE + 20'h8, 64'(written));
  reg_read(PF_XLATE_BASE + 20'h8, value);
  expect_true(value == 64'(written), $sformatf("cap register reads %0d", value));

  latency_min = 100;
  latency_max = 200;
  for (int f = 1; f <= 5; f++) begin
    setup_func(f, 1);
    for (int k = 0; k < 16; k++) begin
      host.map(f, 64'(k) * SIZE_4K, 1, PHYS_BASE + 64'(f * 16 + k) * SIZE_4K, 1'b1, 1'b1);
    end
  end
  for (int f = 1; f <= 4; f++) latency_of_func[f] = Stall;

  // Functions 1 to 4 ask for every page at once
  for (int k = 0; k < 8; k++) begin
    for (int f = 1; f <= 4; f++) begin
      lookup_item item;
      item = make(k % 2, f, 64'(k) * SIZE_4K + 64'h40, 1'b0, k < 4);
      issue(item);
    end
  end
  wait_cycles(300);

  // Function 5 walks while they wait
  start = cycle;
  for (int k = 0; k < 12; k++) begin
    lookup_item item;
    item = make(k % NUM_XL_CLIENTS, 5, 64'(k) * SIZE_4K + 64'h80, 1'b1, 1'b1);
    fast.push_back(item);
    issue(item);
  end
  foreach (fast[k]) begin
    wait_done(fast[k]);
    expect_true(fast[k].rsp.status == XL_OK, $sformatf("lookup %0d of function 5", k));
  end
  $display("walker_cap: function 5 answered 12 lookups in %0d cycles, stalled functions held up to %0d walkers",
           cycle - start, stalled_walkers_max);
  expect_true(cycle - start < Stall / 2, "function 5 waited for the stalled functions' walkers");
  for (int f = 1; f <= 5; f++) begin
    expect_true(walkers_max[f] <= Cap, $sformatf(
                "function %0d held %0d walkers, cap %0d", f, walkers_max[f], Cap));
  end
  for (int f = 1; f <= 4; f++) begin
    expect_true(walkers_max[f] == Cap, $sformatf(
                "function %0d never reached the cap (%0d walkers)", f, walkers_max[f]));
  end
  expect_true(stalled_walkers_max <= WALKERS / 2, $sformatf(
              "four stalled functions held %0d of %0d walkers", stalled_walkers_max, WALKERS));
endtask

// ===========================================================================
// Function reset beside a walker's tag pick
// ===========================================================================

// A VF reset that also clears Bus Master Enable reaches a walker in the
// cycle after it picked the tag request of its next level, before the
// request is shown. The reset's abort answers the walk and the pick is
// dropped. The bound checkers then see a walker that is aborted and without
// Bus Master Enable, which must not count as refused. The later rounds land
// the reset one to three cycles after that point.
task automatic test_reset_pick();
  lookup_item item;
  setup_func(5, 3);
  latency_of_func[5] = 60;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] iova;
    int        requests;
    int        took;
    int        waited;
    iova = 64'h0000_0000_4000_0000 + 64'(round) * SIZE_2M;
    host.map(5, iova, 1, PHYS_BASE + 64'(round) * SIZE_4K, 1'b1, 1'b1);
    requests = requests_of_func[5];
    item     = make(round % NUM_XL_CLIENTS, 5, iova + 64'h20, 1'b0, 1'b1);
    issue(item);

    // The control inputs take one cycle more than the done event to reach
    // the walker, so the reset is set in the cycle after the done is driven
    waited = 0;
    @(negedge clk);
    while (!done_valid && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    expect_true(done_valid, "first table read of the walk not ended");
    repeat (round + 1) @(posedge clk);
    cfg_func_ctrl.quiesce_req[5] = 1'b1;
    cfg_func_ctrl.bus_master[5]  = 1'b0;
    wait_done(item);
    expect_true(item.rsp.status == XL_VF_DISABLED, $sformatf(
                "round %0d: walk answered %s at the reset", round, item.rsp.status.name()));
    if (round == 0) begin
      expect_true(requests_of_func[5] - requests == 1, $sformatf(
                  "%0d tag requests shown, the dropped pick showed none",
                  requests_of_func[5] - requests));
    end
    reset_funcs(NUM_FUNC'(1) << 5, took);
    cfg_func_ctrl.bus_master[5] = 1'b1;
    wait_cycles(20);
  end

  lookup(0, 5, 64'h0000_0000_4000_0040, 1'b0, item);
  expect_true(item.rsp.status == XL_OK, $sformatf("walk after the resets answered %s",
                                                  item.rsp.status.name()));
endtask
