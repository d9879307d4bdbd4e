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
  rand int  pcie_ready_percent;
  rand int  mac_ready_percent[NUM_PORTS];
  rand int  gap_cycles[NUM_PORTS];
  rand bit  finite_completion_credits;
  rand int  completion_timeout;
  rand int  acl_rules;
  rand int  preload_epoch;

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

  constraint link_c {
    pcie_ready_percent dist {100 := 2, [60:99] :/ 3};
    foreach (mac_ready_percent[p]) mac_ready_percent[p] dist {100 := 1, [40:99] :/ 3};
    foreach (gap_cycles[p]) gap_cycles[p] inside {[2:40]};
  }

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
  rand int             levels;
  rand int             port;
  rand int             tx_port;
  rand int             vlans;
  rand int             rx_rings;
  rand int             rx_size_log;
  rand int             tx_size_log;
  rand int             buffer_bytes;
  rand bit             irq_enable;
  rand action_kind_e   default_kind;
  rand int             default_queue;
  rand int             keys;

  constraint shape_c {
    levels dist {1 := 1, 2 := 2, 3 := 4};
    port inside {[0:1]};
    tx_port inside {[0:1]};
    vlans inside {[1:3]};
    rx_rings inside {[1:2]};
    rx_size_log inside {[3:5]};
    tx_size_log inside {[3:4]};
    buffer_bytes dist {2048 := 1, 4096 := 1, 9216 := 3};
    irq_enable dist {1 := 3, 0 := 1};
    default_kind dist {ACT_DELIVER := 5, ACT_FORWARD := 2, ACT_DROP := 1};
    default_queue inside {[0:2]};
    keys inside {[8:24]};
  }

  // A one-level table covers 2 MB, which holds the small rings and buffers only
  constraint small_space_c {
    if (levels == 1) {
      buffer_bytes <= 4096;
      rx_size_log <= 5;
    }
  }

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

  rand buffer_kind_e kind;
  rand page_size_e   page_size;
  rand int           offset;
  rand bit           byte_aligned;

  constraint kind_c {
    kind dist {BUFFER_MAPPED := 85, BUFFER_HOLE := 4, BUFFER_NO_PERMISSION := 4,
               BUFFER_OUT_OF_RANGE := 3, BUFFER_WALK_ERROR := 4};
    if (levels == 1) kind != BUFFER_WALK_ERROR;
  }

  constraint page_c {
    page_size dist {PAGE_4K := 6, PAGE_2M := 3, PAGE_1G := 1};
    if (levels < 2) page_size == PAGE_4K;
    if (levels < 3 || !page_1g) page_size != PAGE_1G;
    if (kind == BUFFER_OUT_OF_RANGE) page_size == PAGE_4K;
  }

  constraint offset_c {
    offset inside {[0:4095]};
    byte_aligned dist {0 := 4, 1 := 1};
  }

  function void post_randomize();
    if (!byte_aligned || !odd_offsets) offset = offset & ~63;
  endfunction

endclass

// =============================================================================
// One TX descriptor
// =============================================================================

class hep_rand_tx;

  rand int  length;
  rand bit  bad_length;
  rand bit  read_error;
  rand inject_kind_e error_kind;

  constraint length_c {
    length dist {[60:127] :/ 3, [128:1518] :/ 4, [1519:9216] :/ 3};
    bad_length dist {0 := 30, 1 := 1};
    read_error dist {0 := 15, 1 := 1};
    error_kind dist {INJECT_POISON := 2, INJECT_UR := 2, INJECT_CA := 2, INJECT_NO_COMPLETION := 1};
  }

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
