// =============================================================================
// hep_rand_config.svh : random settings of a run, a function and a buffer
// =============================================================================

typedef enum int {
  BUFFER_MAPPED,
  BUFFER_HOLE,
  BUFFER_NO_PERMISSION,
  BUFFER_OUT_OF_RANGE,
  BUFFER_WALK_ERROR
} buffer_kind_e;

// =============================================================================
// Run: host, link and MAC models
// =============================================================================

class hep_rand_config;

  rand int  num_vfs;
  rand int  active_vfs;
  rand int  epochs;
  rand int  frames_per_epoch;
  rand int  host_latency;
  rand int  host_jitter;
  rand int  split_percent;
  rand bit  finite_completion_credits;
  rand int  completion_timeout;
  rand int  acl_rules;
  rand int  preload_epoch;

  rand draw_t pcie_ready_draw;
  rand draw_t mac_ready_draw_0;
  rand draw_t mac_ready_draw_1;
  rand draw_t gap_draw_0;
  rand draw_t gap_draw_1;

  int       pcie_ready_percent;
  int       mac_ready_percent[NUM_PORTS];
  int       gap_cycles[NUM_PORTS];

  constraint sizes_c {
    num_vfs inside {[4:16]};
    active_vfs inside {[3:6]};
    active_vfs <= num_vfs - 1;
    epochs inside {[8:10]};
    frames_per_epoch inside {[50:100]};
    preload_epoch inside {[2:4]};
    acl_rules inside {[4:24]};
  }

  constraint host_c {
    host_latency inside {[100:900]};
    host_jitter inside {[0:200]};
    split_percent inside {[0:90]};
    completion_timeout inside {[3000:6000]};
  }

  // Ready 100% of cycles or a random share, with weights 2:3 (PCIe) and 1:3 (MAC)
  function void post_randomize();
    draw_t mac_draws[NUM_PORTS] = '{mac_ready_draw_0, mac_ready_draw_1};
    draw_t gap_draws[NUM_PORTS] = '{gap_draw_0, gap_draw_1};
    pcie_ready_percent = hep_rand_pick::chance(pcie_ready_draw, 2, 3) ?
                         hep_rand_pick::uniform(pcie_ready_draw, 60, 99) : 100;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mac_ready_percent[p] = hep_rand_pick::chance(mac_draws[p], 1, 3) ?
                             hep_rand_pick::uniform(mac_draws[p], 40, 99) : 100;
      gap_cycles[p] = hep_rand_pick::uniform(gap_draws[p], 2, 40);
    end
  endfunction

  function string describe();
    return $sformatf({"%0d VFs (%0d set up), %0d epochs of %0d frames, host %0d+%0d cycles, ",
                      "split %0d%%, PCIe ready %0d%%, MAC ready %0d%%/%0d%%, gaps %0d/%0d, ",
                      "completion credits %s, timeout %0d, %0d ACL rules, preload after epoch %0d"},
                     num_vfs, active_vfs, epochs, frames_per_epoch, host_latency, host_jitter,
                     split_percent, pcie_ready_percent, mac_ready_percent[0], mac_ready_percent[1],
                     gap_cycles[0], gap_cycles[1], finite_completion_credits ? "finite" : "infinite",
                     completion_timeout, acl_rules, preload_epoch);
  endfunction

endclass

// =============================================================================
// One VF: tables, rings, classification
// =============================================================================

class hep_rand_vf;

  int                  func;
  rand int             port;
  rand int             tx_port;
  rand int             vlans;
  rand int             rx_rings;
  rand int             rx_size_log;
  rand int             tx_size_log;
  rand int             default_queue;
  rand int             keys;

  rand draw_t          levels_draw;
  rand draw_t          buffer_draw;
  rand draw_t          irq_draw;
  rand draw_t          default_draw;

  int                  levels;
  int                  buffer_bytes;
  bit                  irq_enable;
  action_kind_e        default_kind;

  constraint shape_c {
    port inside {[0:1]};
    tx_port inside {[0:1]};
    vlans inside {[1:3]};
    rx_rings inside {[1:2]};
    rx_size_log inside {[3:5]};
    tx_size_log inside {[3:4]};
    default_queue inside {[0:2]};
    keys inside {[8:24]};
  }

  // A one-level table covers 2 MB, which holds the small rings and buffers only
  function void post_randomize();
    int sizes[3] = '{2048, 4096, 9216};
    action_kind_e kinds[3] = '{ACT_DELIVER, ACT_FORWARD, ACT_DROP};
    levels = 1 + hep_rand_pick::weighted(levels_draw, '{1, 2, 4});
    buffer_bytes = sizes[hep_rand_pick::weighted(buffer_draw, '{1, 1, 3}, (levels == 1) ? 32'b011 : '1)];
    irq_enable = !hep_rand_pick::chance(irq_draw, 3, 1);
    default_kind = kinds[hep_rand_pick::weighted(default_draw, '{5, 2, 1})];
  endfunction

  function string describe();
    return $sformatf("VF %0d: %0d levels, port %0d, TX port %0d, %0d VLANs, %0d RX rings of %0d, TX ring of %0d, buffers %0d, irq %0d, default %s queue %0d, %0d keys",
                     func, levels, port, tx_port, vlans, rx_rings, 1 << rx_size_log,
                     1 << tx_size_log, buffer_bytes, irq_enable, default_kind.name(),
                     default_queue, keys);
  endfunction

endclass

// =============================================================================
// One DMA buffer: page size, offset and the fault it should raise
// =============================================================================

class hep_rand_buffer;

  int                levels;
  bit                page_1g;
  bit                rx;
  bit                odd_offsets = 1;

  rand int           offset;
  rand draw_t        kind_draw;
  rand draw_t        page_draw;
  rand draw_t        aligned_draw;

  buffer_kind_e      kind;
  page_size_e        page_size;
  bit                byte_aligned;

  constraint offset_c {
    offset inside {[0:4095]};
  }

  // Kind first, then a page size that the table depth and the kind allow
  function void post_randomize();
    bit [31:0] allowed = '1;
    if (levels == 1) allowed[BUFFER_WALK_ERROR] = 0;
    kind = buffer_kind_e'(hep_rand_pick::weighted(kind_draw, '{85, 4, 4, 3, 4}, allowed));
    allowed = '1;
    if (levels < 3 || !page_1g) allowed[PAGE_1G] = 0;
    if (levels < 2) allowed = 1 << PAGE_4K;
    // A faulting buffer takes large pages more often, so that each fault meets each page size
    if (kind == BUFFER_MAPPED) page_size = page_size_e'(hep_rand_pick::weighted(page_draw, '{6, 3, 1}, allowed));
    else page_size = page_size_e'(hep_rand_pick::weighted(page_draw, '{1, 1, 1}, allowed));
    byte_aligned = hep_rand_pick::chance(aligned_draw, 4, 1);
    if (!byte_aligned || !odd_offsets) offset = offset & ~63;
  endfunction

endclass

// =============================================================================
// One TX descriptor
// =============================================================================

class hep_rand_tx;

  rand draw_t length_band_draw;
  rand draw_t length_draw;
  rand draw_t bad_length_draw;
  rand draw_t read_error_draw;
  rand draw_t error_kind_draw;

  int         length;
  bit         bad_length;
  bit         read_error;
  inject_kind_e error_kind;

  function void post_randomize();
    case (hep_rand_pick::weighted(length_band_draw, '{3, 4, 3}))
      0:       length = hep_rand_pick::uniform(length_draw, 60, 127);
      1:       length = hep_rand_pick::uniform(length_draw, 128, 1518);
      default: length = hep_rand_pick::uniform(length_draw, 1519, 9216);
    endcase
    bad_length = hep_rand_pick::chance(bad_length_draw, 30, 1);
    read_error = hep_rand_pick::chance(read_error_draw, 15, 1);
    error_kind = inject_kind_e'(hep_rand_pick::weighted(error_kind_draw, '{2, 2, 2, 1}));
  endfunction

endclass

// =============================================================================
// State of one VF in a random run
// =============================================================================

class hep_rand_slot;

  hep_rand_vf        setup;
  int                func;
  bit                up;
  bit                excluded;
  int                rx_pairs[$];
  int                tx_pair;
  bit [63:0]         rx_base[$];
  bit [63:0]         tx_base;
  bit [63:0]         rx_buffer[int][int];
  buffer_kind_e      rx_kind[int][int];
  page_size_e        rx_page[int][int];
  int                rx_length[int];
  bit [63:0]         tx_buffer[int];
  buffer_kind_e      tx_kind[int];
  bit [11:0]         vlan_ids[$];
  flow_key_t         keys[$];
  bit                busy_key[int];
  bit [63:0]         next_iova;

endclass

// =============================================================================
// Host latency of one epoch
// =============================================================================

typedef enum int {
  PHASE_NORMAL,
  PHASE_SLOW_WALKS,
  PHASE_SLOW_DESCRIPTORS,
  PHASE_SLOW_HOST
} phase_kind_e;

class hep_rand_phase;

  rand draw_t   kind_draw;
  rand draw_t   latency_draw;
  rand draw_t   pace_draw;
  rand int      slow_mask;

  phase_kind_e  kind = PHASE_NORMAL;
  int           latency;
  bit           paced = 1;

  // Slow reads take 1 to 10 us at 450 MHz, and half of the slow epochs send
  // at line rate without waiting for room in the packet buffer.
  // +NORMAL_HOST keeps every epoch at the run's own latency, after the same
  // draws, so that a seed runs short and its other choices stay as they are.
  function void post_randomize();
    kind = phase_kind_e'(hep_rand_pick::weighted(kind_draw, '{3, 1, 1, 1}));
    latency = hep_rand_pick::uniform(latency_draw, 450, 4500);
    paced = kind == PHASE_NORMAL || hep_rand_pick::chance(pace_draw, 1, 1);
    if ($test$plusargs("NORMAL_HOST")) begin
      kind = PHASE_NORMAL;
      paced = 1;
    end
  endfunction

  function bit slow_function(int slot);
    return slow_mask[slot % 32];
  endfunction

  function string describe();
    return (kind == PHASE_NORMAL) ? "normal host latency" :
           $sformatf("%s at %0d cycles, %s", kind.name(), latency,
                     paced ? "paced" : "unpaced");
  endfunction

endclass
