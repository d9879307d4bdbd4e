// =============================================================================
// tb_hep_xlate_tests.svh : test scenarios of the translation testbench
// =============================================================================

localparam logic [63:0] PHYS_BASE = 64'h0000_0200_0000_0000;
localparam logic [63:0] SIZE_4K = 64'h1000;
localparam logic [63:0] SIZE_2M = 64'h20_0000;
localparam logic [63:0] SIZE_1G = 64'h4000_0000;

// Mapped pages of each function, for random picks
bit [63:0] mapped_of[NUM_FUNC][$];
int level_of[NUM_FUNC][$];

function automatic bit [63:0] page_bytes(int level);
  return 64'd1 << (12 + 9 * (level - 1));
endfunction

// Map a page with random permissions (mostly both)
function automatic void map_page(int func, bit [63:0] iova, int level, bit [63:0] phys);
  int pick;
  bit read;
  bit write;
  pick  = $urandom_range(9);
  read  = (pick != 0);
  write = (pick != 1);
  host.map(func, iova, level, phys, read, write);
  mapped_of[func].push_back(iova);
  level_of[func].push_back(level);
endfunction

// Give a mapped page both permissions, for tests that need the walk to end
// with a translation whatever the random draw of map_page
function automatic void allow_access(int func, int index);
  bit [63:0] addr;
  addr                = host.entry_addr(func, mapped_of[func][index], level_of[func][index]);
  host.mem[addr][2:1] = 2'b11;
endfunction

function automatic bit [63:0] random_in_page(int func);
  int        k;
  bit [63:0] bytes;
  k     = $urandom_range(mapped_of[func].size() - 1);
  bytes = page_bytes(level_of[func][k]);
  return mapped_of[func][k] + ({$urandom(), $urandom()} & (bytes - 1));
endfunction

// Functions 1 to 4 with 3, 2, 1 and 3 levels and pages of every size
task automatic build_tables();
  bit [63:0] phys;
  phys = PHYS_BASE;
  setup_func(1, 3);
  setup_func(2, 2);
  setup_func(3, 1);
  setup_func(4, 3);
  for (int k = 0; k < 24; k++) begin
    map_page(1, 64'h0000_0000_0010_0000 + 64'(k) * SIZE_4K * 7, 1, phys + 64'(k) * SIZE_4K);
    map_page(2, 64'h0000_0000_0020_0000 + 64'(k) * SIZE_4K * 3, 1, phys + 64'(k + 64) * SIZE_4K);
    map_page(3, 64'(k) * SIZE_4K * 5, 1, phys + 64'(k + 128) * SIZE_4K);
    map_page(4, 64'h0000_0010_0000_0000 + 64'(k) * SIZE_4K * 9, 1, phys + 64'(k + 192) * SIZE_4K);
  end
  for (int k = 0; k < 6; k++) begin
    map_page(1, 64'h0000_0000_4000_0000 + 64'(k) * SIZE_2M * 3, 2,
             phys + 64'h1000_0000 + 64'(k) * SIZE_2M);
    map_page(2, 64'h0000_0000_0800_0000 + 64'(k) * SIZE_2M, 2,
             phys + 64'h2000_0000 + 64'(k) * SIZE_2M);
    map_page(4, 64'h0000_0020_0000_0000 + 64'(k) * SIZE_2M * 5, 2,
             phys + 64'h3000_0000 + 64'(k) * SIZE_2M);
  end
  for (int k = 0; k < 2; k++) begin
    map_page(1, 64'h0000_0040_0000_0000 + 64'(k) * SIZE_1G, 3,
             phys + 64'h40_0000_0000 + 64'(k) * SIZE_1G);
    map_page(4, 64'h0000_0060_0000_0000 + 64'(k) * SIZE_1G * 2, 3,
             phys + 64'h80_0000_0000 + 64'(k) * SIZE_1G);
  end
endtask

// Random lookups over functions 1 to 4, mostly on mapped pages
task automatic random_lookups(int count, int pin_pct, int hold_max);
  for (int n = 0; n < count; n++) begin
    lookup_item        item;
    int                func;
    bit         [63:0] iova;
    func = 1 + $urandom_range(3);
    case ($urandom_range(
      19
    ))
      0:       iova = {$urandom(), $urandom()} & 64'h0000_007F_FFFF_FFFF;
      1:       iova = {$urandom(), $urandom()};
      default: iova = random_in_page(func);
    endcase
    item = make(
      $urandom_range(
        NUM_XL_CLIENTS - 1
      ),
      func,
      iova,
      $urandom_range(
        1
      ),
      $urandom_range(
        99
      ) < pin_pct,
      $urandom_range(
        hold_max)
    );
    issue(item);
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(6));
    while (outstanding > 120) @(posedge clk);
  end
endtask

function automatic bit [63:0] leaf_addr(int func, bit [63:0] iova, int level);
  return host.entry_addr(func, iova, level);
endfunction

// ===========================================================================
// Scenarios
// ===========================================================================

task automatic test_sizes();
  build_tables();
  random_lookups(1500, 85, 30);
endtask

task automatic test_faults();
  lookup_item item;
  build_tables();
  setup_func(5, 3);
  setup_func(6, 2);
  setup_func(7, 1);
  setup_func(8, 3);
  host.map(5, 64'h1000, 1, PHYS_BASE, 1'b1, 1'b0);
  host.map(5, 64'h20_0000, 1, PHYS_BASE, 1'b0, 1'b1);
  host.map(5, 64'h4000_0000, 2, PHYS_BASE, 1'b1, 1'b1);
  host.map(5, 64'h40_0000_0000, 3, PHYS_BASE, 1'b1, 1'b1);
  host.map(6, 64'h1000, 1, PHYS_BASE, 1'b1, 1'b1);
  host.map(7, 64'h1000, 1, PHYS_BASE, 1'b1, 1'b1);
  host.map(8, 64'h1000, 1, PHYS_BASE, 1'b1, 1'b1);

  // Not present at each level, permission, large leaves
  lookup(0, 5, 64'h2000, 1'b0, item);
  lookup(0, 5, 64'h60_0000, 1'b0, item);
  lookup(1, 5, 64'h1_0000_0000, 1'b0, item);
  lookup(1, 5, 64'h1000, 1'b1, item);
  lookup(1, 5, 64'h1008, 1'b0, item);
  lookup(2, 5, 64'h20_0010, 1'b0, item);
  lookup(2, 5, 64'h20_0010, 1'b1, item);
  lookup(2, 5, 64'h4012_3456, 1'b1, item);
  lookup(2, 5, 64'h40_1234_5678, 1'b1, item);
  host.map(5, 64'h6000_0000, 2, PHYS_BASE, 1'b1, 1'b1);
  host.unmap(5, 64'h6000_0000, 2);
  lookup(0, 5, 64'h6000_1000, 1'b0, item);

  // Out of range for each level count
  lookup(0, 5, 64'h80_0000_0000, 1'b0, item);
  lookup(0, 6, 64'h4000_0000, 1'b0, item);
  lookup(0, 7, 64'h20_0000, 1'b0, item);
  lookup(0, 7, 64'hFFFF_0000_0000_0000, 1'b0, item);

  // Function disabled in its four ways
  set_enable(6, 1'b0);
  lookup(1, 6, 64'h1000, 1'b0, item);
  set_enable(6, 1'b1);
  lookup(1, 6, 64'h1000, 1'b0, item);
  cfg_func_ctrl.enable[7] = 1'b0;
  lookup(1, 7, 64'h1000, 1'b0, item);
  cfg_func_ctrl.enable[7]     = 1'b1;
  cfg_func_ctrl.bus_master[7] = 1'b0;
  lookup(1, 7, 64'h1000, 1'b0, item);
  cfg_func_ctrl.bus_master[7] = 1'b1;
  lookup(1, 7, 64'h1000, 1'b0, item);
  cfg_func_ctrl.quiesce_req[8] = 1'b1;
  lookup(2, 8, 64'h1000, 1'b0, item);
  wait_cycles(10);
  cfg_func_ctrl.quiesce_req[8] = 1'b0;
  wait_cycles(10);
  lookup(2, 8, 64'h1000, 1'b0, item);
  lookup(2, 0, 64'h1000, 1'b0, item);

  // Table read failures of each kind, on fresh pages
  for (int k = 0; k < 4; k++) begin
    bit [63:0] iova;
    iova = 64'h0000_0000_00A0_0000 + 64'(k) * SIZE_4K;
    host.map(5, iova, 1, PHYS_BASE + 64'(k) * SIZE_4K, 1'b1, 1'b1);
    inject[leaf_addr(5, iova, 1)] = read_status_e'(k + 1);
    lookup(k % 3, 5, iova, 1'b0, item);
  end
  random_lookups(400, 90, 20);
endtask

task automatic test_walk_cache();
  lookup_item item;
  int         reads_start;
  setup_func(1, 3);
  host.map(1, 64'h4000_0000, 2, PHYS_BASE, 1'b1, 1'b1);
  host.map(1, 64'h4080_0000, 1, PHYS_BASE + SIZE_2M, 1'b1, 1'b1);
  host.map(1, 64'h4080_1000, 1, PHYS_BASE + SIZE_2M + SIZE_4K, 1'b1, 1'b1);

  reads_start = reads_of_func[1];
  lookup(0, 1, 64'h4000_0123, 1'b1, item);
  expect_true(reads_of_func[1] - reads_start == 2, "2 MB page walk reads two levels");
  reads_start = reads_of_func[1];
  lookup(1, 1, 64'h4000_1456, 1'b0, item);
  expect_true(reads_of_func[1] - reads_start == 0,
              "second 4 KB page of a 2 MB page refills from the walk cache");
  lookup(2, 1, 64'h401F_F000, 1'b0, item);
  expect_true(reads_of_func[1] - reads_start == 0, "last 4 KB page of the 2 MB page");
  reads_start = reads_of_func[1];
  lookup(0, 1, 64'h4080_0010, 1'b0, item);
  expect_true(reads_of_func[1] - reads_start == 2, "cached level-3 table entry saves one read");
  reads_start = reads_of_func[1];
  lookup(1, 1, 64'h4080_1010, 1'b0, item);
  expect_true(reads_of_func[1] - reads_start == 1, "cached level-2 table entry saves two reads");
endtask

task automatic test_parallel();
  lookup_item        items  [$];
  bit         [63:0] shared;
  latency_min = 400;
  latency_max = 600;
  setup_func(3, 1);
  for (int k = 0; k < 40; k++) begin
    host.map(3, 64'(k) * SIZE_4K, 1, PHYS_BASE + 64'(k) * SIZE_4K, 1'b1, 1'b1);
  end
  shared = 64'(39) * SIZE_4K;
  for (int k = 0; k < 32; k++) begin
    items.push_back(make(k % 3, 3, 64'(k) * SIZE_4K + 64'h10, 1'b0, 1'b1, 10));
  end
  for (int k = 0; k < 6; k++) begin
    items.push_back(make(k % 3, 3, shared + 64'(k * 8), 1'b1, 1'b1, 10));
  end
  foreach (items[k]) issue(items[k]);
  foreach (items[k]) wait_done(items[k]);
  expect_true(tags_busy_max == WALKERS, $sformatf("%0d walks at once", tags_busy_max));
  expect_true(reads_of_addr[leaf_addr(3, shared, 1)] == 1, "misses on one page merge");
endtask

task automatic test_poison();
  lookup_item        item;
  bit         [63:0] iova;
  int                reads_start;
  setup_func(2, 2);
  iova = 64'h0060_0000;
  host.map(2, iova, 1, PHYS_BASE, 1'b1, 1'b1);
  inject[leaf_addr(2, iova, 1)]      = RD_POISON;
  inject_once[leaf_addr(2, iova, 1)] = 1'b1;
  item                               = make(0, 2, iova, 1'b0, 1'b1);
  item.check                         = 1'b0;
  issue(item);
  wait_done(item);
  expect_true(item.rsp.status == XL_READ_ERROR, "poisoned walk read is a read error");
  reads_start = reads_of_func[2];
  lookup(0, 2, iova, 1'b0, item);
  expect_true(item.rsp.status == XL_OK && reads_of_func[2] > reads_start, "faults are not cached");
  // Poison at the upper level
  iova = 64'h0E00_0000;
  host.map(2, iova, 1, PHYS_BASE, 1'b1, 1'b1);
  inject[leaf_addr(2, iova, 2)]      = RD_POISON;
  inject_once[leaf_addr(2, iova, 2)] = 1'b1;
  item                               = make(1, 2, iova, 1'b1, 1'b1);
  item.check                         = 1'b0;
  issue(item);
  wait_done(item);
  expect_true(item.rsp.status == XL_READ_ERROR, "poisoned upper-level read");
  lookup(1, 2, iova, 1'b1, item);
endtask

task automatic test_prefetch();
  lookup_item item;
  lookup_item warm;
  int         reads_start;
  setup_func(1, 3);
  host.map(1, 64'h7000, 1, PHYS_BASE, 1'b1, 1'b1);
  warm = make(2, 1, 64'h7010, 1'b0, 1'b0);
  issue(warm);
  warm = make(2, 1, 64'h9000, 1'b0, 1'b0);
  issue(warm);
  // Three reads in a row for each prefetch walk
  wait_cycles(8 * latency_max);
  reads_start = reads_of_func[1];
  lookup(0, 1, 64'h7ABC, 1'b1, item);
  expect_true(item.rsp.status == XL_OK && reads_of_func[1] == reads_start,
              "pinning lookup hits the prefetched entry");
endtask

// Pages of the prefetch burst, one leaf each
function automatic bit [63:0] burst_page(int k);
  return 64'h0000_0000_0040_0000 + 64'(k) * SIZE_4K;
endfunction

task automatic issue_prefetches(int first, int count);
  for (int k = first; k < first + count; k++) begin
    lookup_item prefetch;
    prefetch = make(2, 1, burst_page(k) + 64'h40, 1'b0, 1'b0);
    issue(prefetch);
  end
endtask

task automatic test_prefetch_burst();
  localparam int Pages = 2 * WALKERS;
  lookup_item item;
  lookup_item pinned[$];
  int         reads_start;
  int         waited;
  bit         all_read;
  setup_func(1, 3);
  for (int k = 0; k < 2 * Pages; k++) begin
    host.map(1, burst_page(k), 1, PHYS_BASE + 64'(k) * SIZE_4K, 1'b1, 1'b1);
  end

  // Burst alone: every prefetch walks once, later pins read nothing
  issue_prefetches(0, Pages);
  waited   = 0;
  all_read = 1'b0;
  while (!all_read && waited < 40 * latency_max) begin
    @(posedge clk);
    waited++;
    all_read = 1'b1;
    for (int k = 0; k < Pages; k++) begin
      if (!reads_of_addr.exists(leaf_addr(1, burst_page(k), 1))) all_read = 1'b0;
    end
  end
  wait_cycles(latency_max + 100);
  for (int k = 0; k < Pages; k++) begin
    bit [63:0] leaf;
    leaf = leaf_addr(1, burst_page(k), 1);
    expect_true(reads_of_addr.exists(leaf) && reads_of_addr[leaf] == 1,
                $sformatf("prefetch %0d of the burst walked once", k));
  end
  reads_start = reads_of_func[1];
  for (int k = 0; k < Pages; k++) begin
    lookup(0, 1, burst_page(k) + 64'h80, 1'b1, item);
    expect_true(item.rsp.status == XL_OK, $sformatf("pinned lookup %0d of the burst", k));
  end
  expect_true(reads_of_func[1] == reads_start, "pinned lookups after the burst hit");

  // Pins right behind the burst join the queued or running prefetch walks
  issue_prefetches(Pages, Pages);
  for (int k = Pages; k < 2 * Pages; k++) begin
    item = make(k % 2, 1, burst_page(k) + 64'hC0, 1'b1, 1'b1);
    issue(item);
    pinned.push_back(item);
  end
  foreach (pinned[n]) begin
    wait_done(pinned[n]);
    expect_true(pinned[n].rsp.status == XL_OK, $sformatf("pinned lookup %0d behind the burst", n));
  end
  for (int k = Pages; k < 2 * Pages; k++) begin
    bit [63:0] leaf;
    leaf = leaf_addr(1, burst_page(k), 1);
    expect_true(reads_of_addr.exists(leaf) && reads_of_addr[leaf] == 1,
                $sformatf("page %0d behind the burst walked once", k));
  end
endtask

task automatic test_prefetch_reset();
  localparam int Pages = 2 * WALKERS;
  lookup_item item;
  int         waited;
  latency_min = 300;
  latency_max = 400;
  setup_func(1, 3);
  for (int k = 0; k < Pages; k++) begin
    host.map(1, burst_page(k), 1, PHYS_BASE + 64'(k) * SIZE_4K, 1'b1, 1'b1);
  end

  // Half of the burst walks, the other half waits for a walker
  issue_prefetches(0, Pages);
  while (queue_of[2].size() != 0) @(posedge clk);
  wait_cycles(20);

  // Function reset while prefetches are queued
  cfg_func_ctrl.quiesce_req[1] = 1'b1;
  waited                       = 0;
  while (!quiesce_ack[1] && waited < 2048) begin
    @(posedge clk);
    waited++;
  end
  expect_true(quiesce_ack[1], "quiesce acknowledged with prefetches queued");
  cfg_func_ctrl.quiesced[1] = 1'b1;
  waited = 0;
  while (waited < 5000) begin
    bit busy;
    busy = 1'b0;
    foreach (tag_state[t]) if (tag_state[t] != TAG_FREE && tag_func[t] == 1) busy = 1'b1;
    if (!busy) break;
    @(posedge clk);
    waited++;
  end
  cfg_func_ctrl.reset_req[1] = 1'b1;
  waited                     = 0;
  while (!reset_ack[1] && waited < 2048) begin
    @(posedge clk);
    waited++;
  end
  expect_true(reset_ack[1], "reset acknowledged within 2048 cycles");
  cfg_func_ctrl.quiesce_req[1] = 1'b0;
  cfg_func_ctrl.quiesced[1]    = 1'b0;
  cfg_func_ctrl.reset_req[1]   = 1'b0;

  // No queued prefetch walks after the reset
  wait_cycles(8 * latency_max);
  for (int k = WALKERS; k < Pages; k++) begin
    expect_true(!reads_of_addr.exists(leaf_addr(1, burst_page(k), 1)),
                $sformatf("queued prefetch %0d discarded by the reset", k));
  end
  lookup(0, 1, burst_page(Pages - 1) + 64'h80, 1'b1, item);
  expect_true(item.rsp.status == XL_OK, "function walks again after the reset");
endtask

task automatic test_inval_pin();
  lookup_item        item;
  lookup_item        again;
  bit         [31:0] cookie;
  longint            at;
  int                reads_start;
  setup_func(1, 3);
  host.map(1, 64'h5000, 1, PHYS_BASE, 1'b1, 1'b1);
  item                = make(0, 1, 64'h5123, 1'b1, 1'b1);
  item.manual_release = 1'b1;
  issue(item);
  wait_done(item);
  expect_true(item.rsp.status == XL_OK, "pin taken");
  host.map(1, 64'h5000, 1, PHYS_BASE + 64'h77_0000, 1'b1, 1'b1);
  invalidate(1, 0, 64'h5000, 0, cookie);
  wait_cycles(2000);
  expect_true(record_index(cookie) < 0, "record waits for the pinned transfer");
  release_pin(item);
  wait_record(cookie, 2000, at);
  reads_start = reads_of_func[1];
  lookup(1, 1, 64'h5FF8, 1'b1, again);
  expect_true(reads_of_func[1] > reads_start, "lookup after the record walks again");
  expect_true(again.rsp.phys_addr == PHYS_BASE + 64'h77_0FF8, "new mapping after the record");
endtask

task automatic test_dr05();
  lookup_item        item;
  bit         [31:0] cookie;
  longint            at;
  bit         [63:0] region;
  region = 64'h0000_0000_4020_0000;
  setup_func(1, 3);
  host.map(1, region, 2, PHYS_BASE, 1'b1, 1'b1);
  lookup(0, 1, region + 64'h5010, 1'b0, item);
  lookup(1, 1, region + 64'h9020, 1'b0, item);
  expect_true(item.rsp.page_size == PAGE_2M, "2 MB leaf");
  inval_seen[1] = 1'b1;

  // Remap one 4 KB page of the 2 MB page and invalidate that page
  host.map(1, region + 64'h5000, 1, PHYS_BASE + 64'h1234_5000, 1'b1, 1'b1);
  invalidate(1, 0, region + 64'h5000, 0, cookie);
  wait_record(cookie, 2000, at);
  lookup(2, 1, region + 64'h5010, 1'b0, item);
  expect_true(item.rsp.phys_addr == PHYS_BASE + 64'h1234_5010, "DR-05: page sees its new mapping");
  // Another page of the old 2 MB page may still use the cached leaf, and
  // both mappings give the same address
  item       = make(0, 1, region + 64'h9020, 1'b0, 1'b1);
  item.check = 1'b0;
  issue(item);
  wait_done(item);
  expect_true(item.rsp.status == XL_OK && item.rsp.phys_addr == PHYS_BASE + 64'h9020,
              "untouched page of the split 2 MB page");
  lookup(0, 1, region + 64'h1_7020, 1'b0, item);
endtask

task automatic test_dr10();
  lookup_item        out_of_range[$];
  lookup_item        in_range    [$];
  bit         [31:0] cookie;
  longint            at;
  longint            last;
  setup_func(4, 3);
  for (int k = 0; k < 8; k++) begin
    host.map(4, 64'h10_0000 + 64'(k) * SIZE_4K, 1, PHYS_BASE + 64'(k) * SIZE_4K, 1'b1, 1'b1);
  end
  for (int k = 0; k < 8; k++) begin
    lookup_item item;
    item                = make(k % 3, 4, 64'h10_0000 + 64'(k) * SIZE_4K, 1'b0, 1'b1);
    item.manual_release = 1'b1;
    issue(item);
    wait_done(item);
    if (k >= 2 && k < 5) in_range.push_back(item);
    else out_of_range.push_back(item);
  end
  invalidate(4, 1, 64'h10_0000 + 2 * SIZE_4K, 3 * SIZE_4K, cookie);
  wait_cycles(300);
  expect_true(record_index(cookie) < 0, "range record waits for pins in_range the range");
  foreach (in_range[k]) begin
    release_pin(in_range[k]);
    wait_cycles(40);
  end
  last = cycle;
  wait_record(cookie, INVAL_LIMIT + 100, at);
  expect_true(at >= 0 && at - last <= INVAL_LIMIT,
              "DR-10: record does not wait for pins out_of_range the range");
  foreach (out_of_range[k]) expect_true(!out_of_range[k].released, "out_of_range pins still held");
  foreach (out_of_range[k]) release_pin(out_of_range[k]);
endtask

task automatic test_latency();
  build_tables();
  fork
    random_lookups(2500, 90, 1500);
    begin
      for (int n = 0; n < 40; n++) begin
        bit [31:0] cookie;
        int        func;
        func = 1 + $urandom_range(3);
        wait_cycles($urandom_range(200, 20));
        case ($urandom_range(
          2
        ))
          0: invalidate(func, 0, random_in_page(func) & ~64'hFFF, 0, cookie);
          1:
          invalidate(func, 1, random_in_page(func) & ~64'hFFF, 64'(1 + $urandom_range(600
                     )) * SIZE_4K, cookie);
          default: invalidate(func, 2, 0, 0, cookie);
        endcase
      end
    end
  join
endtask

task automatic test_restart();
  lookup_item        item;
  lookup_item        other;
  bit         [31:0] cookie;
  longint            start;
  latency_min     = 1000;
  latency_max     = 1100;
  sample_at_issue = 1'b1;
  setup_func(3, 1);
  for (int k = 0; k < 16; k++) begin
    host.map(3, 64'(k) * SIZE_4K, 1, PHYS_BASE + 64'(k) * SIZE_4K, 1'b1, 1'b1);
  end

  // Invalidations of other pages leave a walk alone
  start = cycle;
  item  = make(0, 3, 64'h3000, 1'b0, 1'b1);
  issue(item);
  for (int k = 4; k < 14; k++) begin
    wait_cycles(60);
    invalidate(3, 0, 64'(k) * SIZE_4K, 0, cookie);
  end
  wait_done(item);
  expect_true(reads_of_addr[leaf_addr(3, 64'h3000, 1)] == 1, "uncovered walk not restarted");
  expect_true(cycle - start < 2 * latency_max + 400, "uncovered walk not starved");

  // A walk of the invalidated page restarts and sees the new table
  other = make(1, 3, 64'hF040, 1'b1, 1'b1);
  issue(other);
  wait_cycles(300);
  host.map(3, 64'hF000, 1, PHYS_BASE + 64'h55_5000, 1'b1, 1'b1);
  invalidate(3, 0, 64'hF000, 0, cookie);
  wait_done(other);
  expect_true(reads_of_addr[leaf_addr(3, 64'hF000, 1)] == 2, "covered walk restarted");
  expect_true(other.rsp.phys_addr == PHYS_BASE + 64'h55_5040, "restarted walk uses the new entry");
endtask

task automatic test_reset();
  lookup_item items       [$];
  int         waited;
  int         reads_start;
  latency_min = 300;
  latency_max = 400;
  build_tables();
  for (int k = 0; k < 20; k++) begin
    lookup_item item;
    item       = make(k % 3, 1, random_in_page(1), 1'b0, 1'b1, 20);
    item.check = 1'b0;
    items.push_back(item);
    issue(item);
  end
  wait_cycles(60);
  cfg_func_ctrl.quiesce_req[1] = 1'b1;
  waited                       = 0;
  while (!quiesce_ack[1] && waited < 2048) begin
    @(posedge clk);
    waited++;
  end
  expect_true(quiesce_ack[1], "quiesce acknowledged");
  foreach (items[k]) begin
    expect_true(items[k].done, "lookup answered reads_start the quiesce ack");
    expect_true((items[k].rsp.status == XL_OK || items[k].rsp.status == XL_VF_DISABLED),
                "quiesce outcome");
  end
  cfg_func_ctrl.quiesced[1] = 1'b1;
  while (pins.size() != 0) @(posedge clk);
  // Reads of the function drain in the tracker
  waited = 0;
  while (waited < 5000) begin
    bit busy;
    busy = 1'b0;
    foreach (tag_state[t]) if (tag_state[t] != TAG_FREE && tag_func[t] == 1) busy = 1'b1;
    if (!busy) break;
    @(posedge clk);
    waited++;
  end
  cfg_func_ctrl.reset_req[1] = 1'b1;
  waited                     = 0;
  while (!reset_ack[1] && waited < 2048) begin
    @(posedge clk);
    waited++;
  end
  expect_true(reset_ack[1], "reset acknowledged within 2048 cycles");
  cfg_func_ctrl.quiesce_req[1] = 1'b0;
  cfg_func_ctrl.quiesced[1]    = 1'b0;
  cfg_func_ctrl.reset_req[1]   = 1'b0;
  wait_cycles(3);
  expect_true(!quiesce_ack[1] && !reset_ack[1], "acks fall after the requests");

  // Entries of the function are gone, others stay
  reads_start = reads_of_func[1];
  lookup(0, 1, items[0].iova, 1'b0, items[0]);
  expect_true(reads_of_func[1] > reads_start, "function reset killed its entries");
  random_lookups(300, 90, 20);
endtask

task automatic test_pf_flr();
  logic       [63:0] data;
  lookup_item        item;
  build_tables();
  random_lookups(200, 90, 10);
  settle();
  cfg_func_ctrl.quiesce_req = '1;
  while (quiesce_ack != '1) @(posedge clk);
  cfg_func_ctrl.quiesced  = '1;
  cfg_func_ctrl.reset_req = '1;
  while (reset_ack != '1) @(posedge clk);
  cfg_func_ctrl.quiesce_req = '0;
  cfg_func_ctrl.quiesced    = '0;
  cfg_func_ctrl.reset_req   = '0;
  for (int f = 1; f <= 4; f++) begin
    host.enable[f] = 1'b0;
    reg_read(PF_XLATE_BASE + 20'(f * 16 + 8), data);
    expect_true(data == 0, "PF FLR clears XL_CTRL");
  end
  reg_read(PF_INVAL_BASE + 20'h20, data);
  expect_true(data == 64'd8, "PF FLR empties the command queue");
  lookup(0, 1, mapped_of[1][0], 1'b0, item);
endtask

task automatic test_gen_wrap();
  build_tables();
  fork
    random_lookups(1500, 90, 20);
    begin
      for (int n = 0; n < 40; n++) begin
        bit     [31:0] cookie;
        longint        at;
        invalidate(2, (n % 3 == 0) ? 1 : 2, 64'h20_0000, 64'h10_0000, cookie);
        wait_record(cookie, 20000, at);
      end
    end
  join
endtask

task automatic test_queue_full();
  lookup_item        item;
  logic       [63:0] data;
  bit         [31:0] cookie;
  longint            at;
  setup_func(1, 3);
  host.map(1, 64'h5000, 1, PHYS_BASE, 1'b1, 1'b1);
  item                = make(0, 1, 64'h5000, 1'b0, 1'b1);
  item.manual_release = 1'b1;
  issue(item);
  wait_done(item);
  allow_discard = 1'b1;
  for (int n = 0; n < 9; n++) begin
    invalidate(1, 0, 64'h5000, 0, cookie);
  end
  commands.delete(cookie);
  reg_read(PF_INVAL_BASE + 20'h20, data);
  expect_true(data == 64'h0000_0001_0000_0000, "full queue: no free slot, one discarded");
  reg_read(PF_XLATE_BASE + 20'h18, data);
  expect_true(data == 64'h103, "XL_CTRL reads back");
  reg_read(PF_XLATE_BASE + 20'h00, data);
  expect_true(data == 0, "PF translation settings read 0");
  release_pin(item);
  wait_record(cookie - 1, 2000, at);
  wait_cycles(100);
  reg_read(PF_INVAL_BASE + 20'h20, data);
  expect_true(data == 64'h0000_0001_0000_0008, "queue free again");
endtask

task automatic test_random();
  build_tables();
  ready_pct = 60;
  fork
    random_lookups(3000, 80, 200);
    begin
      for (int n = 0; n < 30; n++) begin
        bit [31:0] cookie;
        int        func;
        func = 1 + $urandom_range(3);
        wait_cycles($urandom_range(400, 50));
        case ($urandom_range(
          2
        ))
          0: invalidate(func, 0, random_in_page(func) & ~64'hFFF, 0, cookie);
          1:
          invalidate(func, 1, random_in_page(func) & ~64'hFFF, 64'(1 + $urandom_range(1000
                     )) * SIZE_4K, cookie);
          default: invalidate(func, 2, 0, 0, cookie);
        endcase
      end
    end
  join
endtask

// A completion record leaves while a walk read waits for non-posted credits
function automatic bit walk_read_presented();
  return eg_walk_valid;
endfunction

task automatic test_record_pass();
  lookup_item        item;
  bit         [31:0] cookie;
  longint            at;
  int                waited;
  setup_func(1, 3);
  host.map(1, 64'h5000, 1, PHYS_BASE, 1'b1, 1'b1);
  host.map(1, 64'h9000, 1, PHYS_BASE + SIZE_4K, 1'b1, 1'b1);
  @(negedge clk);
  np_block = 1'b1;
  item     = make(0, 1, 64'h5123, 1'b0, 1'b1);
  issue(item);
  waited = 0;
  while (!walk_read_presented() && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  expect_true(walk_read_presented(), "walk read not presented");
  invalidate(1, 0, 64'h9000, 0, cookie);
  wait_record(cookie, 2000, at);
  expect_true(walk_read_presented() && !item.done, "walk read taken without credits");
  @(negedge clk);
  np_block = 1'b0;
  wait_done(item);
  expect_true(item.rsp.status == XL_OK, "lookup after the credits return");
endtask

// ===========================================================================
// Bus Master Enable
// ===========================================================================

// Wait for a number of table reads of a function, at most limit cycles
task automatic wait_reads_of(int func, int count, int limit);
  int waited;
  waited = 0;
  while (reads_of_func[func] < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  expect_true(reads_of_func[func] >= count, $sformatf("%0d reads of function %0d", count, func));
endtask

// A three-level walk loses Bus Master Enable after its first table read left.
// Its next level asks for no tag and the walk faults with VF disabled.
task automatic test_master_walk();
  lookup_item item;
  bit [63:0]  iova;
  int         requests;
  int         disabled_faults;
  int         read_faults;
  build_tables();
  allow_access(1, 3);
  allow_access(1, 24);
  iova                = mapped_of[1][3] + 64'h18;
  latency_of_func[1]  = 400;
  requests            = requests_of_func[1];
  item                = make(0, 1, iova, 1'b0, 1'b1);
  issue(item);
  wait_reads_of(1, 1, 2000);
  wait_cycles(20);
  cfg_func_ctrl.bus_master[1] = 1'b0;
  wait_done(item);
  expect_true(item.rsp.status == XL_VF_DISABLED, $sformatf(
              "walk after the clear answered %s", item.rsp.status.name()));
  expect_true(reads_of_func[1] == 1, $sformatf("%0d table reads left, one expected",
                                               reads_of_func[1]));
  expect_true(requests_of_func[1] - requests == 1, $sformatf(
              "%0d tag requests of the walk, one expected", requests_of_func[1] - requests));
  expect_true(withdrawn_of_func[1] == 0, "no read of the walk held a tag at the clear");
  wait_cycles(200);
  expect_true(faults_of[1][XL_VF_DISABLED] == 1, "one fault record of reason VF disabled");

  // The function walks again once the bit is set
  cfg_func_ctrl.bus_master[1] = 1'b1;
  latency_of_func[1]          = 0;
  wait_cycles(20);
  lookup(1, 1, iova, 1'b0, item);
  expect_true(item.rsp.status == XL_OK, $sformatf("walk after Bus Master Enable is set again answered %s",
                                               item.rsp.status.name()));

  // A read waiting at egress when the bit clears is withdrawn and ends the
  // walk with the fault of VF disabled, not a table read error
  iova = mapped_of[1][24] + 64'h1234;
  disabled_faults = faults_of[1][XL_VF_DISABLED];
  read_faults     = faults_of[1][XL_READ_ERROR];
  @(negedge clk);
  np_block = 1'b1;
  item     = make(2, 1, iova, 1'b1, 1'b1);
  issue(item);
  while (!(eg_walk_valid && eg_walk.func == 1)) @(posedge clk);
  cfg_func_ctrl.bus_master[1] = 1'b0;
  wait_done(item);
  @(negedge clk);
  np_block = 1'b0;
  expect_true(item.rsp.status == XL_VF_DISABLED, $sformatf(
              "walk whose read was withdrawn answered %s", item.rsp.status.name()));
  expect_true(withdrawn_of_func[1] == 1, "the held read was withdrawn");
  wait_cycles(200);
  expect_true(faults_of[1][XL_VF_DISABLED] - disabled_faults == 1, $sformatf(
              "%0d fault records of reason VF disabled for the withdrawn walk, one expected",
              faults_of[1][XL_VF_DISABLED] - disabled_faults));
  expect_true(faults_of[1][XL_READ_ERROR] == read_faults, $sformatf(
              "%0d fault records of reason table read error for the withdrawn walk",
              faults_of[1][XL_READ_ERROR] - read_faults));
  cfg_func_ctrl.bus_master[1] = 1'b1;
endtask

// Completion records wait while the PF's Bus Master Enable is clear, leave
// once it is set, and are dropped by a PF reset
task automatic test_master_inval();
  bit     [31:0] cookie_vf;
  bit     [31:0] cookie_pf;
  bit     [31:0] cookie_lost;
  longint        at;
  longint        set_at;
  logic   [63:0] data;
  int            waited;
  build_tables();
  random_lookups(100, 90, 10);
  settle();

  cfg_func_ctrl.bus_master[0] = 1'b0;
  wait_cycles(20);
  invalidate(1, 2, 0, 0, cookie_vf);
  invalidate(0, 2, 0, 0, cookie_pf);
  wait_cycles(1500);
  expect_true(record_index(cookie_vf) < 0 && record_index(cookie_pf) < 0,
              "records held while the PF's Bus Master Enable is clear");
  cfg_func_ctrl.bus_master[0] = 1'b1;
  set_at = cycle;
  wait_record(cookie_vf, 600, at);
  expect_true(at >= 0 && at - set_at <= INVAL_LIMIT, "VF command record after the set");
  wait_record(cookie_pf, 600, at);
  expect_true(at >= 0 && at - set_at <= INVAL_LIMIT, "function 0 command record after the set");

  // A record held at a PF reset is discarded
  cfg_func_ctrl.bus_master[0] = 1'b0;
  wait_cycles(20);
  invalidate(2, 2, 0, 0, cookie_lost);
  wait_cycles(600);
  expect_true(record_index(cookie_lost) < 0, "record held before the PF reset");
  cfg_func_ctrl.quiesce_req = '1;
  waited = 0;
  while (quiesce_ack != '1 && waited < 2048) begin
    @(posedge clk);
    waited++;
  end
  expect_true(quiesce_ack == '1, "quiesce acknowledged with a record held");
  cfg_func_ctrl.quiesced  = '1;
  cfg_func_ctrl.reset_req = '1;
  waited = 0;
  while (reset_ack != '1 && waited < 2048) begin
    @(posedge clk);
    waited++;
  end
  expect_true(reset_ack == '1, "reset acknowledged");
  cfg_func_ctrl.quiesce_req   = '0;
  cfg_func_ctrl.quiesced      = '0;
  cfg_func_ctrl.reset_req     = '0;
  cfg_func_ctrl.bus_master[0] = 1'b1;
  commands.delete(cookie_lost);
  wait_cycles(1000);
  expect_true(record_index(cookie_lost) < 0, "record discarded by the PF reset");
  reg_read(PF_INVAL_BASE + 20'h20, data);
  expect_true(data == 64'd8, "PF reset frees every command slot");
endtask

// Bus Master Enable of the PF and of VFs 1 to 4 cleared and set at random
// under lookups and invalidations
task automatic test_master_random();
  bit done;
  build_tables();
  ready_pct   = 70;
  latency_min = 20;
  latency_max = 300;
  done        = 1'b0;
  fork
    begin
      random_lookups(2500, 80, 100);
      done = 1'b1;
    end
    begin
      for (int n = 0; n < 25; n++) begin
        bit [31:0] cookie;
        int        func;
        func = 1 + $urandom_range(3);
        wait_cycles($urandom_range(400, 50));
        invalidate(func, $urandom_range(1) ? 2 : 0, random_in_page(func) & ~64'hFFF, 0, cookie);
      end
    end
    begin
      // Mostly short clears of VFs, so that many land beside a tag request
      while (!done) begin
        int func;
        func = ($urandom_range(7) == 0) ? 0 : 1 + $urandom_range(3);
        wait_cycles($urandom_range(80, 5));
        @(negedge clk);
        cfg_func_ctrl.bus_master[func] = 1'b0;
        wait_cycles(($urandom_range(3) == 0) ? $urandom_range(800, 100) : $urandom_range(40, 1));
        @(negedge clk);
        cfg_func_ctrl.bus_master[func] = 1'b1;
      end
    end
  join
  cfg_func_ctrl.bus_master = '1;

  // No host read fails here, so no walk ends as a table read error
  wait_cycles(200);
  for (int func = 0; func < NUM_FUNC; func++) begin
    expect_true(faults_of[func][XL_READ_ERROR] == 0, $sformatf(
                "function %0d: %0d fault records of reason table read error",
                func, faults_of[func][XL_READ_ERROR]));
  end
  $display("master_random: %0d walk reads withdrawn", withdrawn_of_func.sum());
endtask

// A walk read withdrawn at egress ends its walk as VF disabled, also when
// Bus Master Enable is set again before the read's done reaches the walker.
// In the second round an invalidation of the page has marked the walk for a
// restart while its read was held.
task automatic test_master_withdrawn();
  lookup_item item;
  setup_func(5, 3);
  for (int round = 0; round < 2; round++) begin
    bit [63:0] iova;
    bit [31:0] cookie;
    int        withdrawn;
    int        disabled_faults;
    int        read_faults;
    int        waited;
    iova = 64'h0000_0000_0030_0000 + 64'(round) * SIZE_2M;
    host.map(5, iova, 1, PHYS_BASE + 64'(round) * SIZE_4K, 1'b1, 1'b1);
    withdrawn       = withdrawn_of_func[5];
    disabled_faults = faults_of[5][XL_VF_DISABLED];
    read_faults     = faults_of[5][XL_READ_ERROR];

    // Read held at egress, then withdrawn at the clear
    @(negedge clk);
    np_block = 1'b1;
    item     = make(round, 5, iova + 64'h88, 1'b0, 1'b1);
    issue(item);
    waited = 0;
    while (!(eg_walk_valid && eg_walk.func == 5) && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(eg_walk_valid && eg_walk.func == 5, "walk read not presented");
    if (round == 1) begin
      invalidate(5, 0, iova, 0, cookie);
      wait_cycles(30);
      expect_true(dut.u_walk.restart_q != '0, "the invalidation marked no walk for a restart");
      expect_true(eg_walk_valid && !item.done, "walk read no longer held");
    end
    cfg_func_ctrl.bus_master[5] = 1'b0;
    waited = 0;
    while (withdrawn_of_func[5] == withdrawn && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    expect_true(withdrawn_of_func[5] - withdrawn == 1, "the held read was withdrawn");

    // Set again while the withdrawn read is still open
    expect_true(pending_reads.size() == 1, "the withdrawn read ended before the set");
    cfg_func_ctrl.bus_master[5] = 1'b1;
    @(negedge clk);
    np_block = 1'b0;
    wait_done(item);
    expect_true(item.rsp.status == XL_VF_DISABLED, $sformatf(
                "round %0d: walk whose read was withdrawn before the set answered %s", round,
                item.rsp.status.name()));
    wait_cycles(200);
    expect_true(faults_of[5][XL_VF_DISABLED] - disabled_faults == 1, $sformatf(
                "round %0d: %0d fault records of reason VF disabled, one expected", round,
                faults_of[5][XL_VF_DISABLED] - disabled_faults));
    expect_true(faults_of[5][XL_READ_ERROR] == read_faults, $sformatf(
                "round %0d: %0d fault records of reason table read error", round,
                faults_of[5][XL_READ_ERROR] - read_faults));

    lookup(1, 5, iova + 64'h90, 1'b0, item);
    expect_true(item.rsp.status == XL_OK, $sformatf("round %0d: walk after the set answered %s",
                                                    round, item.rsp.status.name()));
  end
endtask

// A level read that left before a Bus Master Enable clear times out while the
// bit is clear. The walk ends as a table read error. An answer given while
// the bit is still clear takes the function state as any lookup does and is
// VF disabled (round 0). An answer given after the bit is set again, in the
// cycle of the done, stays a table read error (round 1).
task automatic test_master_timeout();
  lookup_item item;
  setup_func(5, 3);
  latency_of_func[5] = 300;
  for (int round = 0; round < 2; round++) begin
    bit [63:0]     iova;
    bit [63:0]     addr;
    int            reads;
    int            disabled_faults;
    int            read_faults;
    int            waited;
    xlate_status_e expected;
    iova = 64'h0000_0000_0050_0000 + 64'(round) * SIZE_2M;
    host.map(5, iova, 1, PHYS_BASE + 64'(round) * SIZE_4K, 1'b1, 1'b1);
    addr              = leaf_addr(5, iova, 1);
    inject[addr]      = RD_TIMEOUT;
    inject_once[addr] = 1'b0;
    reads             = reads_of_func[5];
    disabled_faults   = faults_of[5][XL_VF_DISABLED];
    read_faults       = faults_of[5][XL_READ_ERROR];

    // Clear once the level-1 read has left, long before it times out
    item = make(round, 5, iova + 64'h10, 1'b1, 1'b1);
    issue(item);
    wait_reads_of(5, reads + 3 - round, 4000);
    wait_cycles(20);
    expect_true(!item.done, "walk answered before the clear");
    cfg_func_ctrl.bus_master[5] = 1'b0;
    if (round == 1) begin
      waited = 0;
      while (!(done_valid && done.status == RD_TIMEOUT) && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      expect_true(done_valid && done.status == RD_TIMEOUT, "no timeout done of the walk read");
      cfg_func_ctrl.bus_master[5] = 1'b1;
    end
    wait_done(item);
    expected = (round == 0) ? XL_VF_DISABLED : XL_READ_ERROR;
    expect_true(item.rsp.status == expected, $sformatf(
                "round %0d: walk whose read timed out after the clear answered %s, expected %s",
                round, item.rsp.status.name(), expected.name()));
    wait_cycles(200);
    expect_true(faults_of[5][XL_READ_ERROR] - read_faults == int'(round == 1), $sformatf(
                "round %0d: %0d fault records of reason table read error", round,
                faults_of[5][XL_READ_ERROR] - read_faults));
    expect_true(faults_of[5][XL_VF_DISABLED] - disabled_faults == int'(round == 0), $sformatf(
                "round %0d: %0d fault records of reason VF disabled", round,
                faults_of[5][XL_VF_DISABLED] - disabled_faults));
    inject.delete(addr);
    inject_once.delete(addr);
    cfg_func_ctrl.bus_master[5] = 1'b1;
    wait_cycles(20);
  end

  latency_of_func[5] = 0;
  lookup(0, 5, 64'h0000_0000_0050_0018, 1'b1, item);
  expect_true(item.rsp.status == XL_OK, $sformatf("walk after the set answered %s",
                                                  item.rsp.status.name()));
endtask

`include "tb_hep_xlate_protocol.svh"

task automatic run_test(string name);
  case (name)
    "sizes":      test_sizes();
    "faults":     test_faults();
    "walk_cache": test_walk_cache();
    "parallel":   test_parallel();
    "poison":     test_poison();
    "prefetch":   test_prefetch();
    "prefetch_burst": test_prefetch_burst();
    "prefetch_reset": test_prefetch_reset();
    "inval_pin":  test_inval_pin();
    "dr05":       test_dr05();
    "dr10":       test_dr10();
    "latency":    test_latency();
    "restart":    test_restart();
    "reset":      test_reset();
    "pf_flr":     test_pf_flr();
    "gen_wrap":   test_gen_wrap();
    "queue_full": test_queue_full();
    "random":     test_random();
    "reset_burst": test_reset_burst();
    "late_read":  test_late_read();
    "publish_race": test_publish_race();
    "walk_starve": test_walk_starve();
    "timeout_tag": test_timeout_tag();
    "uncovered_fill": test_uncovered_fill();
    "join_fault": test_join_fault();
    "prefetch_other": test_prefetch_other();
    "walker_order": test_walker_order();
    "walker_cap": test_walker_cap();
    "record_pass": test_record_pass();
    "master_walk": test_master_walk();
    "master_inval": test_master_inval();
    "master_random": test_master_random();
    "master_withdrawn": test_master_withdrawn();
    "master_timeout": test_master_timeout();
    "reset_pick": test_reset_pick();
    default:      fail($sformatf("unknown test %s", name));
  endcase
endtask
