// =============================================================================
// hep_ref_model.svh : transaction-level reference model of Hobart-EP
// =============================================================================

localparam longint unsigned NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

typedef enum int {
  OUT_FORWARD,
  OUT_DELIVER,
  OUT_DROP,
  OUT_TX_SENT,
  OUT_TX_FAILED,
  OUT_ABORTED
} outcome_kind_e;

typedef struct {
  bit        valid;
  bit [63:0] buffer;
  int        length;
} posted_desc_t;

class hep_fault;
  int            func;
  xlate_status_e reason;
  access_e       access;
  bit [63:0]     iova;

  function string describe();
    return $sformatf("fault func %0d reason %0d access %0d iova %h", func, reason, access, iova);
  endfunction
endclass

class hep_outcome;
  hep_frame      frame;
  int            port;
  outcome_kind_e kind;
  int            func;
  counter_e      counter;
  parse_result_t parse;
  int            pair = -1;
  int            index = -1;
  int            target_pair = -1;
  bit [63:0]     buffer;
  bit [63:0]     phys[$];
  int            wb_length;
  desc_status_e  wb_status;
  hep_fault      fault;
  bit            writeback;
  xlate_status_e wb_fault_reason = XL_OK;

  // Received frames: descriptors posted to the target ring when the frame was
  // sent (-1 while the ring cannot take one), the function's PB_CAP then, and
  // whether the outcome is still open to settle_rx
  bit            rx;
  longint        posted_mark = -1;
  int            ring_clears;
  int            cap_blocks = PKT_BLOCKS;
  bit            deliver_verdict;
  bit            open;

  // Set by the scoreboard while it settles an open outcome
  longint unsigned leave_cycle = NEVER;
  int            alt_counter = -1;
  int            overflow_row = -1;

  function string describe();
    return $sformatf("%s -> %s func %0d counter %s pair %0d index %0d",
                     (frame != null) ? frame.describe() : "none", kind.name(), func,
                     counter.name(), pair, index);
  endfunction
endclass

class hep_ring_model;
  bit [63:0]    base;
  int           size_log;
  bit           enable;
  int           vector;
  bit           irq_enable;
  int           tail;
  int           next;
  bit           stopped;
  posted_desc_t posted[int];
  hep_outcome   used[int];
  longint unsigned used_count;

  // Descriptors posted and taken since enable was last set
  longint       posted_count;
  longint       taken_count;
  int           clears;

  function int size();
    return 1 << size_log;
  endfunction

  function void clear();
    tail = 0;
    next = 0;
    stopped = 0;
    posted_count = 0;
    taken_count = 0;
    clears++;
    posted.delete();
  endfunction

  function bit can_take();
    return enable && !stopped;
  endfunction
endclass

class hep_ref_model;

  hep_host_mem      host;
  bit               acl_enable = 1;
  bit               page_1g_enable = 1;

  // Configuration space
  bit [7:0]         bus;
  bit               memory_enable[NUM_FUNC];
  bit               bus_master[NUM_FUNC];
  bit               msix_enable[NUM_FUNC];
  bit               msix_function_mask[NUM_FUNC];
  bit               in_reset[NUM_FUNC];

  // Arrivals of configuration requests that may complete with CRS. The start
  // of a reset is exact (Resets, requests during a function reset), but its
  // end is not visible at the pins, so CRS is accepted up to crs_bound cycles
  // after the start, and the first SC of the function closes the window.
  longint           crs_from[NUM_FUNC];
  longint           crs_until[NUM_FUNC];
  int               crs_bound = 20000;

  bit               vf_enable;
  bit               vf_memory_enable;
  int               num_vfs;
  int               mps_bytes;
  int               mrrs_bytes;
  bit [63:0]        pf_bar;
  bit [63:0]        vf_bar;

  // Translation, queues and fault queue
  bit [63:0]        xl_root[NUM_FUNC];
  int               xl_levels[NUM_FUNC];
  bit               xl_enable[NUM_FUNC];
  bit               qmap_valid[NUM_QUEUE_PAIRS];
  int               qmap_func[NUM_QUEUE_PAIRS];
  int               qmap_local[NUM_QUEUE_PAIRS];
  hep_ring_model    rx_ring[NUM_QUEUE_PAIRS];
  hep_ring_model    tx_ring[NUM_QUEUE_PAIRS];
  int               tx_port[NUM_FUNC];
  int               pb_cap[NUM_FUNC][NUM_PORTS];
  bit [63:0]        fq_base;
  int               fq_size_log;
  bit               fq_enable;
  int               fq_head;
  int               fq_tail;
  longint unsigned  fq_dropped;

  // Classification
  bit               instance_valid[int];
  int               instance_func[int];
  bit [10:0]        default_action[NUM_FUNC];
  bit [10:0]        flow_action[string];
  bit [63:0]        flow_stage[NUM_FUNC][6];
  int               flow_results[NUM_FUNC][$];
  bit               acl_valid[ACL_RULES];
  bit [63:0]        acl_value[ACL_RULES][5];
  bit [63:0]        acl_mask[ACL_RULES][5];
  bit [10:0]        acl_action[ACL_RULES];
  bit [63:0]        acl_stage[11];

  // Mailboxes, indexed by VF
  bit [63:0]        pf_message[NUM_FUNC][4];
  bit [63:0]        vf_message[NUM_FUNC][4];
  bit               pf_to_vf_pending[NUM_FUNC];
  bit               vf_to_pf_pending[NUM_FUNC];

  // Observables
  longint unsigned  counters[NUM_FUNC][NUM_COUNTERS];
  bit               row_touched[NUM_FUNC];
  hep_fault         faults[$];
  hep_outcome       outcomes[$];
  bit [63:0]        msix_address[NUM_FUNC][PF_VECTORS];
  bit [31:0]        msix_data[NUM_FUNC][PF_VECTORS];
  bit               msix_masked[NUM_FUNC][PF_VECTORS];

  // Read errors injected on TX data fail the frame, when set
  bit               tx_read_faults = 0;

  // Keys that may sit in each flow bucket, retired entries included, so that a
  // table-full result is taken only where both buckets of a key may be full
  int               flow_bucket_load[2][FLOW_BUCKETS];

  // MSI-X moderation per vector: interval in microseconds and frame threshold
  int               irq_interval[NUM_FUNC][PF_VECTORS];
  int               irq_threshold[NUM_FUNC][PF_VECTORS];

  function new(hep_host_mem host);
    this.host = host;
    foreach (rx_ring[q]) begin
      rx_ring[q] = new();
      tx_ring[q] = new();
    end
    reset_all();
    crs_clear();
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  function void reset_all();
    bus = 0;
    vf_enable = 0;
    vf_memory_enable = 0;
    num_vfs = 0;
    mps_bytes = 128;
    mrrs_bytes = 512;
    pf_bar = 0;
    vf_bar = 0;
    foreach (memory_enable[f]) begin
      memory_enable[f] = 0;
      bus_master[f] = 0;
      msix_enable[f] = 0;
      msix_function_mask[f] = 0;
      in_reset[f] = 0;
      xl_root[f] = 0;
      xl_levels[f] = 0;
      xl_enable[f] = 0;
      tx_port[f] = 0;
      for (int p = 0; p < NUM_PORTS; p++) pb_cap[f][p] = PKT_BLOCKS;
      default_action[f] = 0;
      flow_results[f].delete();
      mailbox_clear(f);
      for (int i = 0; i < 6; i++) flow_stage[f][i] = 0;
      for (int v = 0; v < PF_VECTORS; v++) begin
        msix_address[f][v] = 0;
        msix_data[f][v] = 0;
        msix_masked[f][v] = 1;
      end
      moderation_clear(f);
    end
    foreach (qmap_valid[q]) begin
      qmap_valid[q] = 0;
      qmap_func[q] = 0;
      qmap_local[q] = 0;
      reset_ring(rx_ring[q]);
      reset_ring(tx_ring[q]);
    end
    fq_base = 0;
    fq_size_log = 0;
    fq_enable = 0;
    fq_head = 0;
    fq_tail = 0;
    fq_dropped = 0;
    instance_valid.delete();
    instance_func.delete();
    flow_action.delete();
    foreach (acl_valid[i]) acl_valid[i] = 0;
    foreach (acl_stage[i]) acl_stage[i] = 0;
    clear_counters();
  endfunction

  function void reset_ring(hep_ring_model ring);
    ring.base = 0;
    ring.size_log = 0;
    ring.enable = 0;
    ring.vector = 0;
    ring.irq_enable = 0;
    ring.clear();
  endfunction

  function void mailbox_clear(int f);
    for (int i = 0; i < 4; i++) begin
      pf_message[f][i] = 0;
      vf_message[f][i] = 0;
    end
    pf_to_vf_pending[f] = 0;
    vf_to_pf_pending[f] = 0;
  endfunction

  // Drops the record of earlier outcomes, after a reset that ends them
  function void forget_history();
    outcomes.delete();
    faults.delete();
    foreach (rx_ring[q]) begin
      rx_ring[q].used.delete();
      rx_ring[q].used_count = 0;
      tx_ring[q].used.delete();
      tx_ring[q].used_count = 0;
    end
  endfunction

  // Withdraws the used descriptors of a ring that a reset cut before their
  // writeback, so they are not expected on a port. A received frame that
  // would have been delivered is counted as VF disabled, because RX
  // delivered is counted only when the writeback is sent. Other frames are
  // not counted.
  function void abort_used(hep_ring_model ring, int f);
    foreach (ring.used[index]) begin
      hep_outcome outcome = ring.used[index];
      if (counters[f][outcome.counter] > 0) counters[f][outcome.counter]--;
      if (outcome.rx && outcome.counter == CNT_RX_DELIVERED) begin
        outcome.counter = CNT_DROP_VF_DISABLED;
        count(f, CNT_DROP_VF_DISABLED);
      end
      outcome.kind = OUT_ABORTED;
      outcome.writeback = 0;
    end
    ring.used_count -= ring.used.size();
    ring.used.delete();
  endfunction

  // A failed descriptor read stops the ring: nothing more is fetched or handed
  // out until enable is set again
  function void stop_ring(hep_ring_model ring);
    ring.stopped = 1;
  endfunction

  // A frame that found no packet buffer space, counted on the row of its
  // verdict in place of that verdict
  function void overflow(hep_outcome outcome);
    if (counters[outcome.func][outcome.counter] > 0) counters[outcome.func][outcome.counter]--;
    outcome.kind = OUT_DROP;
    outcome.counter = CNT_DROP_OVERFLOW;
    outcome.pair = -1;
    outcome.index = -1;
    outcome.writeback = 0;
    outcome.fault = null;
    count(outcome.func, CNT_DROP_OVERFLOW);
  endfunction

  function void clear_counters();
    foreach (counters[f]) begin
      row_touched[f] = 0;
      for (int c = 0; c < NUM_COUNTERS; c++) counters[f][c] = 0;
    end
  endfunction

  // ===========================================================================
  // Function state
  // ===========================================================================

  function bit function_exists(int f);
    return f == 0 || (vf_enable && f >= 1 && f <= num_vfs);
  endfunction

  function bit function_active(int f);
    return function_exists(f) && !in_reset[f] && bus_master[f];
  endfunction

  function bit [15:0] requester_id(int f);
    return {bus, 8'(f)};
  endfunction

  function void count(int f, counter_e c);
    counters[f][c]++;
    row_touched[f] = 1;
  endfunction

  // ===========================================================================
  // Configuration writes, dword granular with byte enables
  // ===========================================================================

  // arrival is the cycle of the write's last beat, which places the reset window
  function void config_write(int f, bit [11:0] offset, bit [31:0] value, bit [3:0] be,
                             bit [7:0] captured_bus, longint arrival = 0);
    bit [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i +: 8] = {8{be[i]}};
    bus = captured_bus;
    case (offset & 12'hFFC)
      12'h004: if (be[0]) begin
        memory_enable[f] = value[1];
        bus_master[f] = value[2];
      end
      12'h010: if (f == 0 && be == 4'hF) pf_bar[31:0] = value & 32'hFFF0_0000;
      12'h014: if (f == 0 && be == 4'hF) pf_bar[63:32] = value;
      12'h048: begin
        if (f == 0 && be[1:0] == 2'b11) begin
          mps_bytes = (value[7:5] == 0) ? 128 : 256;
          mrrs_bytes = (value[14:12] == 0) ? 128 : (value[14:12] == 1) ? 256 : 512;
        end
        if (f != 0 && be[1] && value[15]) begin
          vf_reset(f);
          reset_window(f, arrival + 4);
        end
        if (f == 0 && be[1] && value[15]) begin
          pf_reset();
          reset_window_all(arrival + 4, 0);
        end
      end
      12'h080: if (be[3]) begin
        msix_enable[f] = value[31];
        msix_function_mask[f] = value[30];
      end
      12'h158: if (f == 0 && be[0]) begin
        bit enable_now = value[0];
        if (vf_enable && !enable_now) begin
          vf_disable();
          reset_window_all(arrival + 4, 1);
        end
        vf_enable = enable_now;
        vf_memory_enable = value[3];
      end
      12'h160: if (f == 0 && be[1:0] == 2'b11 && !vf_enable)
        num_vfs = (value[15:0] > NUM_VF) ? NUM_VF : int'(value[15:0]);
      12'h174: if (f == 0 && be == 4'hF) vf_bar[31:0] = value & 32'hFFFF_E000;
      12'h178: if (f == 0 && be == 4'hF) vf_bar[63:32] = value;
      default: ;
    endcase
  endfunction

  // Clearing VF Enable resets every VF as a VF FLR does
  function void vf_disable();
    for (int f = 1; f <= NUM_VF; f++) vf_reset(f);
  endfunction

  function void vf_reset(int f);
    memory_enable[f] = 0;
    bus_master[f] = 0;
    msix_enable[f] = 0;
    msix_function_mask[f] = 0;
    for (int v = 0; v < PF_VECTORS; v++) begin
      msix_address[f][v] = 0;
      msix_data[f][v] = 0;
      msix_masked[f][v] = 1;
    end
    moderation_clear(f);
    foreach (qmap_valid[q]) if (qmap_valid[q] && qmap_func[q] == f) begin
      rx_ring[q].enable = 0;
      rx_ring[q].clear();
      tx_ring[q].enable = 0;
      tx_ring[q].clear();
    end
    foreach (flow_action[key]) if (key_function(key) == f) flow_action.delete(key);
    flow_results[f].delete();
    mailbox_clear(f);
  endfunction

  // ===========================================================================
  // Reset windows of configuration requests
  // ===========================================================================

  // Shortest reset of one function, from the generation table
  localparam int SHORTEST_RESET = 4;

  function void crs_clear();
    foreach (crs_from[f]) begin
      crs_from[f] = 0;
      crs_until[f] = -1;
    end
  endfunction

  // Requests arriving from cycle first are treated as in reset
  function void reset_window(int f, longint first);
    crs_from[f] = first;
    crs_until[f] = first + crs_bound;
  endfunction

  function void reset_window_all(longint first, bit vfs_only);
    for (int f = vfs_only ? 1 : 0; f < NUM_FUNC; f++) reset_window(f, first);
  endfunction

  function bit crs_allowed(int f, longint arrival);
    if (f < 0 || f >= NUM_FUNC) return 0;
    return arrival >= crs_from[f] && arrival <= crs_until[f];
  endfunction

  // Within the shortest reset after its start the function is surely in reset
  function bit reset_certain(int f, longint arrival);
    return crs_allowed(f, arrival) && arrival < crs_from[f] + SHORTEST_RESET;
  endfunction

  // An SC shows the reset over from this arrival on
  function void served(int f, longint arrival);
    if (crs_allowed(f, arrival)) crs_until[f] = arrival - 1;
  endfunction

  // A PF FLR clears all state but the captured bus number
  function void pf_reset();
    bit [7:0] kept_bus = bus;
    reset_all();
    bus = kept_bus;
  endfunction

  function int key_function(string key);
    flow_key_t value;
    void'($sscanf(key, "%h", value));
    return int'(value.func);
  endfunction

  // ===========================================================================
  // Register writes, PF BAR0 offset or VF BAR0 offset of function f
  // ===========================================================================

  function int pair_of_local(int f, int local_queue);
    foreach (qmap_valid[q])
      if (qmap_valid[q] && qmap_func[q] == f && qmap_local[q] == local_queue) return q;
    return -1;
  endfunction

  function void register_write(int f, bit [19:0] offset, bit [63:0] value);
    if (f == 0) pf_register_write(offset, value);
    else vf_register_write(f, offset[12:0], value);
  endfunction

  function void pf_register_write(bit [19:0] offset, bit [63:0] value);
    if (offset >= 20'h08080 && offset < 20'h0A080) begin
      mailbox_write(int'((offset - 20'h08000) >> 7), 0, offset[6:0], value);
    end else if (offset >= 20'h10000 && offset < 20'h10410) begin
      int f = int'((offset - 20'h10000) >> 4);
      if (offset[3]) begin
        xl_levels[f] = int'(value[1:0]);
        xl_enable[f] = value[8];
      end else begin
        xl_root[f] = value & 64'h000F_FFFF_FFFF_F000;
      end
    end else if (offset >= 20'h20000 && offset < 20'h22000) begin
      queue_register_write(int'((offset - 20'h20000) >> 6), offset[5:0], value);
    end else if (offset >= 20'h24000 && offset < 20'h24400) begin
      int q = int'((offset - 20'h24000) >> 3);
      if (!rx_ring[q].enable && !tx_ring[q].enable) begin
        qmap_func[q] = int'(value[6:0]);
        qmap_local[q] = int'(value[10:8]);
        qmap_valid[q] = value[16];
      end
    end else if (offset >= 20'h30000 && offset < 20'h30040) begin
      case (offset[5:0])
        6'h00: fq_base = value & ~64'hFFF;
        6'h08: begin
          fq_size_log = int'(value[3:0]);
          fq_enable = value[8];
        end
        6'h10: fq_head = int'(value[11:0]);
        default: ;
      endcase
    end else if (offset >= 20'h31000 && offset < 20'h31000 + 8 * PF_VECTORS) begin
      moderation_write(0, int'((offset - 20'h31000) >> 3), value);
    end else if (offset >= 20'h40000 && offset < 20'h40040) begin
      flow_window_write(0, offset[7:0], value);
    end else if (offset >= 20'h50000 && offset < 20'h60000) begin
      int entry = int'((offset - 20'h50000) >> 3);
      instance_valid[entry] = value[8];
      instance_func[entry] = int'(value[6:0]);
    end else if (offset >= 20'h60000 && offset < 20'h60400) begin
      int f = int'((offset - 20'h60000) >> 3);
      if (f < NUM_FUNC) default_action[f] = value[10:0];
    end else if (offset >= 20'h70000 && offset < 20'h70060) begin
      if (acl_enable) acl_write(offset[7:0], value);
    end else if (offset >= 20'h98000 && offset < 20'h98400) begin
      int f = int'((offset - 20'h98000) >> 3);
      if (f < NUM_FUNC) tx_port[f] = value[0];
    end else if ((offset >= 20'hA0000 && offset < 20'hA0400) ||
                 (offset >= 20'hA8000 && offset < 20'hA8400)) begin
      int f = int'(offset[9:0] >> 3);
      if (f < NUM_FUNC) pb_cap[f][offset[15]] = int'(value[8:0]);
    end else if (offset >= 20'hF0000 && offset < 20'hF0200) begin
      msix_write(0, offset[11:0], value);
    end
  endfunction

  function void vf_register_write(int f, bit [12:0] offset, bit [63:0] value);
    if (offset >= 13'h0100 && offset < 13'h0180) begin
      mailbox_write(f, 1, offset[6:0], value);
    end else if (offset >= 13'h0200 && offset < 13'h0240) begin
      flow_window_write(f, offset[7:0], value);
    end else if (offset >= 13'h0800 && offset < 13'h0800 + 8 * VF_VECTORS) begin
      moderation_write(f, int'((offset - 13'h0800) >> 3), value);
    end else if (offset >= 13'h0400 && offset < 13'h0600) begin
      int q = pair_of_local(f, int'((offset - 13'h0400) >> 6));
      if (q >= 0) queue_register_write(q, offset[5:0], value);
    end else if (offset >= 13'h1000 && offset < 13'h1080) begin
      msix_write(f, offset[11:0], value);
    end
  endfunction

  // Each side writes only its own message, and sets or clears the pending bits
  function void mailbox_write(int f, bit from_vf, bit [6:0] offset, bit [63:0] value);
    if (offset < 7'h20) begin
      if (!from_vf) pf_message[f][offset >> 3] = value;
    end else if (offset < 7'h40) begin
      if (from_vf) vf_message[f][(offset - 7'h20) >> 3] = value;
    end else if (offset == 7'h40) begin
      if (value[0]) pf_to_vf_pending[f] = !from_vf;
      if (value[1]) vf_to_pf_pending[f] = from_vf;
    end
  endfunction

  function void msix_write(int f, bit [11:0] offset, bit [63:0] value);
    int v = int'(offset >> 4);
    if (offset[3]) begin
      msix_data[f][v] = value[31:0];
      msix_masked[f][v] = value[32];
    end else begin
      msix_address[f][v] = value;
    end
  endfunction

  // ===========================================================================
  // MSI-X moderation
  // ===========================================================================

  localparam int MOD_TICK_CYCLES = 450;
  localparam int MOD_LATE_CYCLES = 32;

  function void moderation_clear(int f);
    for (int v = 0; v < PF_VECTORS; v++) begin
      irq_interval[f][v] = 0;
      irq_threshold[f][v] = 0;
    end
  endfunction

  function void moderation_write(int f, int v, bit [63:0] value);
    irq_interval[f][v] = int'(value[9:0]);
    irq_threshold[f][v] = int'(value[23:16]);
  endfunction

  // Cycles at which the windows of one unmasked vector close, for events at
  // the given cycles with the given frame counts. With late set, each window
  // expires at the latest cycle the specification allows, otherwise at the
  // earliest.
  function void moderation_schedule(int f, int v, const ref longint unsigned event_cycle[$],
                                    const ref int event_count[$], input bit late,
                                    ref longint unsigned closes[$]);
    int interval = irq_interval[f][v];
    int threshold = irq_threshold[f][v];
    bit open = 0;
    int count = 0;
    longint unsigned expiry = 0;
    closes.delete();
    foreach (event_cycle[i]) begin
      longint unsigned now = event_cycle[i];
      if (open && now >= expiry) begin
        closes.push_back(expiry);
        open = 0;
      end
      if (interval == 0) begin
        closes.push_back(now);
        continue;
      end
      if (!open) begin
        open = 1;
        count = 0;
        expiry = late ? now + (interval + 1) * MOD_TICK_CYCLES + MOD_LATE_CYCLES
                      : now + interval * MOD_TICK_CYCLES;
      end
      count += event_count[i];
      if (count > 255) count = 255;
      if (threshold != 0 && count >= threshold) begin
        closes.push_back(now);
        open = 0;
      end
    end
    if (open) closes.push_back(expiry);
  endfunction

  // Windows of each expected message: the earliest schedule from the earliest
  // event cycles, the latest from the latest. The message counts of the two
  // differ only when an event falls where the expiry is not fixed.
  function void moderation_windows(int f, int v, const ref longint unsigned event_first[$],
                                   const ref longint unsigned event_last[$],
                                   const ref int event_count[$],
                                   ref longint unsigned close_min[$],
                                   ref longint unsigned close_max[$]);
    moderation_schedule(f, v, event_first, event_count, 0, close_min);
    moderation_schedule(f, v, event_last, event_count, 1, close_max);
  endfunction

  function void queue_register_write(int q, bit [5:0] offset, bit [63:0] value);
    hep_ring_model ring = offset[5] ? tx_ring[q] : rx_ring[q];
    case (offset[4:0])
      5'h00: if (!ring.enable) ring.base = value & ~64'h7F;
      5'h08: begin
        if (!ring.enable) ring.size_log = int'(value[3:0]);
        ring.vector = int'(value[20:16]);
        ring.irq_enable = value[24];
        if (value[8] && !ring.enable) ring.clear();
        ring.enable = value[8];
      end
      5'h18: if (ring.enable) post(q, ring, offset[5], int'(value[11:0]));
      default: ;
    endcase
  endfunction

  // Descriptors between the old and new tail are read from host memory now
  function void post(int q, hep_ring_model ring, bit tx, int tail);
    int f = qmap_func[q];
    while (ring.tail != tail) begin
      posted_desc_t desc;
      bit [63:0] slot = ring.base + 16 * ring.tail;
      bit [63:0] phys;
      if (translate_quiet(f, slot, ACCESS_READ, phys)) begin
        desc.valid = 1;
        desc.buffer = host.read64(phys);
        desc.length = int'({host.read8(phys + 9), host.read8(phys + 8)});
      end else begin
        desc.valid = 0;
      end
      ring.posted[ring.tail] = desc;
      ring.posted_count++;
      if (tx && !ring.stopped) transmit(q, ring, ring.tail, desc);
      ring.tail = (ring.tail + 1) % ring.size();
    end
  endfunction

  // ===========================================================================
  // Flow command window and ACL staging
  // ===========================================================================

  static function flow_key_t key_of_words(bit [63:0] words[6], int f);
    flow_key_t key;
    key.func = 7'(f);
    key.ip_v6 = words[0][8];
    key.protocol = words[0][23:16];
    key.src_port = words[0][47:32];
    key.dst_port = words[0][63:48];
    key.src_addr = {words[1], words[2]};
    key.dst_addr = {words[3], words[4]};
    return key;
  endfunction

  static function void words_of_key(flow_key_t key, output bit [63:0] words[5]);
    words[0] = {key.dst_port, key.src_port, 8'h0, key.protocol, 7'h0, key.ip_v6, 1'b0, key.func};
    words[1] = key.src_addr[127:64];
    words[2] = key.src_addr[63:0];
    words[3] = key.dst_addr[127:64];
    words[4] = key.dst_addr[63:0];
  endfunction

  function void flow_window_write(int f, bit [7:0] offset, bit [63:0] value);
    if (offset < 8'h30) begin
      flow_stage[f][offset >> 3] = value;
    end else if (offset == 8'h30) begin
      bit [63:0] words[6];
      int target;
      flow_key_t key;
      string name;
      int result;
      bit may_be_full = 0;
      foreach (words[i]) words[i] = flow_stage[f][i];
      target = (f == 0) ? int'(words[0][6:0]) : f;
      key = key_of_words(words, target);
      name = $sformatf("%h", key);
      if (!function_exists(target)) begin
        result = FLOW_RES_DENIED;
      end else if (value[1:0] == FLOW_OP_INSERT) begin
        result = flow_action.exists(name) ? FLOW_RES_UPDATED : FLOW_RES_INSERTED;
        if (result == FLOW_RES_INSERTED) may_be_full = flow_occupy(key, 1);
        flow_action[name] = words[5][10:0];
      end else begin
        result = flow_action.exists(name) ? FLOW_RES_DELETED : FLOW_RES_NOT_FOUND;
        if (result == FLOW_RES_DELETED) void'(flow_occupy(key, -1));
        flow_action.delete(name);
      end
      if (flow_results[f].size() < FLOW_RESULT_DEPTH)
        flow_results[f].push_back({value[31:16], 12'h0, may_be_full, 3'(result)});
    end
  endfunction

  // Bucket of each sub-table from the CRC-32 of the key record
  static function void flow_buckets(flow_key_t key, output int bucket[2]);
    bit [31:0] crc = '1;
    for (int i = FLOW_KEY_W - 1; i >= 0; i--) begin
      bit feedback = crc[31] ^ key[i];
      crc = crc << 1;
      if (feedback) crc ^= FLOW_CRC_POLY;
    end
    bucket[0] = int'(crc[10:0]);
    bucket[1] = int'(crc[26:16]);
  endfunction

  // Adds or removes a key, and returns whether both its buckets may have been full
  function bit flow_occupy(flow_key_t key, int change);
    int bucket[2];
    bit full;
    flow_buckets(key, bucket);
    full = flow_bucket_load[0][bucket[0]] >= FLOW_WAYS && flow_bucket_load[1][bucket[1]] >= FLOW_WAYS;
    for (int t = 0; t < 2; t++) flow_bucket_load[t][bucket[t]] += change;
    return full;
  endfunction

  // An insert that the block answered with table full
  function void flow_refused(string name);
    flow_key_t key;
    if (!flow_action.exists(name)) return;
    void'($sscanf(name, "%h", key));
    void'(flow_occupy(key, -1));
    flow_action.delete(name);
  endfunction

  function void flow_occupancy_clear();
    foreach (flow_bucket_load[t, b]) flow_bucket_load[t][b] = 0;
  endfunction

  function void acl_write(bit [7:0] offset, bit [63:0] value);
    if (offset < 8'h58) begin
      acl_stage[offset >> 3] = value;
    end else if (offset == 8'h58) begin
      int rule = int'(value[7:0]);
      acl_valid[rule] = value[16];
      for (int i = 0; i < 5; i++) begin
        acl_value[rule][i] = acl_stage[i];
        acl_mask[rule][i] = acl_stage[5 + i];
      end
      acl_action[rule] = acl_stage[10][10:0];
    end
  endfunction

  // ===========================================================================
  // Translation of one access as the block must see it
  // ===========================================================================

  function walk_result_t translate(int f, bit [63:0] iova, access_e access);
    walk_result_t result;
    if (f == 0) begin
      result.status = XL_OK;
      result.phys = iova;
      result.page_size = PAGE_4K;
      return result;
    end
    if (!xl_enable[f] || !function_active(f)) begin
      result.status = XL_VF_DISABLED;
      return result;
    end
    return hep_page_table::walk(host, xl_root[f], xl_levels[f], iova, access, page_1g_enable);
  endfunction

  function bit translate_quiet(int f, bit [63:0] iova, access_e access, output bit [63:0] phys);
    walk_result_t result = translate(f, iova, access);
    phys = result.phys;
    return result.status == XL_OK;
  endfunction

  // Translates [iova, iova + bytes) page by page, first fault wins
  function hep_fault translate_range(int f, bit [63:0] iova, int bytes, access_e access,
                                     ref bit [63:0] phys[$]);
    bit [63:0] address = iova;
    phys.delete();
    while (address < iova + bytes) begin
      walk_result_t result = translate(f, address, access);
      if (result.status != XL_OK) begin
        hep_fault fault = new();
        fault.func = f;
        fault.reason = result.status;
        fault.access = access;
        fault.iova = address;
        return fault;
      end
      phys.push_back(result.phys);
      address = (address | 64'hFFF) + 1;
    end
    return null;
  endfunction

  // Takes back a fault record that a transfer no longer makes
  function void withdraw_fault(hep_fault fault);
    int size = 1 << fq_size_log;
    foreach (faults[i]) if (faults[i] == fault) begin
      faults.delete(i);
      fq_tail = (fq_tail + size - 1) % size;
      return;
    end
  endfunction

  // Fault records carry the PF's requester ID, so they are dropped as at a
  // full queue while the PF's Bus Master Enable is clear
  function void record_fault(hep_fault fault);
    int size = 1 << fq_size_log;
    if (!fq_enable || (fq_tail + 1) % size == fq_head || !bus_master[0]) begin
      fq_dropped++;
      return;
    end
    faults.push_back(fault);
    fq_tail = (fq_tail + 1) % size;
  endfunction

  static function counter_e fault_counter(xlate_status_e status);
    case (status)
      XL_NOT_PRESENT:  return CNT_DROP_NOT_PRESENT;
      XL_PERMISSION:   return CNT_DROP_PERMISSION;
      XL_OUT_OF_RANGE: return CNT_DROP_OUT_OF_RANGE;
      XL_READ_ERROR:   return CNT_DROP_READ_ERROR;
      default:         return CNT_DROP_VF_DISABLED;
    endcase
  endfunction

  // ===========================================================================
  // Received frames
  // ===========================================================================

  function bit [10:0] acl_lookup(flow_key_t key, output bit hit);
    bit [63:0] words[5];
    words_of_key(key, words);
    hit = 0;
    if (!acl_enable) return 0;
    for (int rule = 0; rule < ACL_RULES; rule++) begin
      bit match = acl_valid[rule];
      for (int i = 0; i < 5; i++)
        if (((words[i] ^ acl_value[rule][i]) & acl_mask[rule][i]) != 0) match = 0;
      if (match) begin
        hit = 1;
        return acl_action[rule];
      end
    end
    return 0;
  endfunction

  function hep_outcome receive(hep_frame frame, int port);
    hep_outcome outcome = new();
    int entry;
    int f;
    bit [10:0] action;
    counter_e drop_counter = CNT_DROP_FLOW;
    bit hit;

    outcome.frame = frame;
    outcome.port = port;
    outcome.kind = OUT_DROP;
    outcome.rx = 1;
    outcome.open = 1;
    outcome.parse = hep_parse_model::parse(frame.bytes);
    outcomes.push_back(outcome);
    entry = port * 4096 + int'(outcome.parse.vlan);
    f = (instance_valid.exists(entry) && instance_valid[entry]) ? instance_func[entry] : -1;
    outcome.func = (f < 0) ? 0 : f;

    // Verdict in the order of the specification
    if (frame.error || frame.length() > MAX_FRAME_BYTES) begin
      outcome.counter = CNT_DROP_MAC_ERROR;
    end else if (outcome.parse.status == PARSE_MALFORMED) begin
      outcome.counter = CNT_DROP_MALFORMED;
    end else if (f < 0) begin
      outcome.counter = CNT_DROP_NO_INSTANCE;
    end else if (!function_active(f)) begin
      outcome.counter = CNT_DROP_VF_DISABLED;
    end else begin
      flow_key_t key = outcome.parse.key;
      string name;
      key.func = 7'(f);
      name = $sformatf("%h", key);
      if (outcome.parse.status != PARSE_OK) begin
        action = default_action[f];
      end else if (flow_action.exists(name)) begin
        action = flow_action[name];
      end else begin
        action = acl_lookup(key, hit);
        if (hit) drop_counter = CNT_DROP_ACL;
        else action = default_action[f];
      end
      case (action[1:0])
        ACT_FORWARD: begin
          outcome.kind = OUT_FORWARD;
          outcome.counter = CNT_RX_FORWARDED;
        end
        ACT_DELIVER: deliver(outcome, f, int'(action[10:8]));
        default: outcome.counter = drop_counter;
      endcase
    end
    count(outcome.func, outcome.counter);
    return outcome;
  endfunction

  function void deliver(hep_outcome outcome, int f, int local_queue);
    int q = pair_of_local(f, local_queue);
    hep_ring_model ring;
    posted_desc_t desc;
    outcome.counter = CNT_DROP_NO_DESC;
    outcome.deliver_verdict = 1;
    outcome.target_pair = q;
    outcome.cap_blocks = pb_cap[f][outcome.port];
    if (q < 0) return;
    ring = rx_ring[q];
    outcome.ring_clears = ring.clears;
    outcome.posted_mark = ring.can_take() ? ring.posted_count : -1;
    if (!ring.can_take() || ring.next == ring.tail) return;

    desc = ring.posted[ring.next];
    outcome.pair = q;
    outcome.index = ring.next;
    outcome.buffer = desc.buffer;
    outcome.writeback = 1;
    ring.used[ring.next] = outcome;
    ring.used_count++;
    ring.next = (ring.next + 1) % ring.size();
    ring.taken_count++;

    if (desc.length < outcome.frame.length()) begin
      outcome.wb_length = 0;
      outcome.wb_status = DESC_ST_TOO_SMALL;
      return;
    end
    outcome.fault = translate_range(f, desc.buffer, outcome.frame.length(), ACCESS_WRITE,
                                    outcome.phys);
    if (outcome.fault != null) begin
      outcome.counter = fault_counter(outcome.fault.reason);
      outcome.wb_length = 0;
      outcome.wb_status = DESC_ST_XLATE;
      record_fault(outcome.fault);
      return;
    end
    outcome.kind = OUT_DELIVER;
    outcome.counter = CNT_RX_DELIVERED;
    outcome.wb_length = outcome.frame.length();
    outcome.wb_status = DESC_ST_OK;

    // Data written, writeback refused by the ring page
    if (!slot_writable(f, ring, outcome.index, outcome.wb_fault_reason)) begin
      outcome.kind = OUT_DROP;
      outcome.counter = fault_counter(outcome.wb_fault_reason);
      outcome.writeback = 0;
    end
  endfunction

  // Whether the writeback of a ring slot translates, and the fault if not.
  // The fault record of a failed writeback is one per writeback TLP, which
  // the model does not place, so it is left to the test.
  function bit slot_writable(int f, hep_ring_model ring, int index, output xlate_status_e reason);
    walk_result_t result;
    reason = XL_OK;
    if (f == 0) return 1;
    result = translate(f, ring.base + 16 * index, ACCESS_WRITE);
    reason = result.status;
    return result.status == XL_OK;
  endfunction

  // ===========================================================================
  // Host frames
  // ===========================================================================

  // An injected read error on any byte of the frame fails the whole frame
  function bit tx_read_fails(posted_desc_t desc, const ref bit [63:0] phys[$]);
    inject_kind_e kind;
    bit [63:0] address = desc.buffer;
    int remaining = desc.length;
    foreach (phys[page]) begin
      int bytes = 4096 - int'(address & 64'hFFF);
      if (bytes > remaining) bytes = remaining;
      if (host.injected((phys[page] & ~64'hFFF) | (address & 64'hFFF), bytes, kind, 0)) return 1;
      address += bytes;
      remaining -= bytes;
    end
    return 0;
  endfunction

  function void transmit(int q, hep_ring_model ring, int index, posted_desc_t desc);
    hep_outcome outcome = new();
    int f = qmap_func[q];
    outcome.kind = OUT_TX_FAILED;
    outcome.func = f;
    outcome.pair = q;
    outcome.index = index;
    outcome.buffer = desc.buffer;
    outcome.port = tx_port[f];
    outcome.counter = CNT_TX_ERROR;
    outcome.writeback = 1;
    outcome.wb_length = 0;
    ring.used[index] = outcome;
    ring.used_count++;
    outcomes.push_back(outcome);
    if (desc.length == 0 || desc.length > MAX_FRAME_BYTES) begin
      outcome.wb_status = DESC_ST_BAD_LENGTH;
    end else begin
      outcome.fault = translate_range(f, desc.buffer, desc.length, ACCESS_READ, outcome.phys);
      if (outcome.fault != null) begin
        outcome.wb_status = DESC_ST_XLATE;
        record_fault(outcome.fault);
      end else if (tx_read_faults && tx_read_fails(desc, outcome.phys)) begin
        outcome.wb_status = DESC_ST_READ_ERROR;
      end else begin
        bit [63:0] address = desc.buffer;
        outcome.frame = new();
        outcome.frame.port = tx_port[f];
        for (int i = 0; i < desc.length; i++) begin
          bit [63:0] page_phys = outcome.phys[((desc.buffer & 64'hFFF) + i) >> 12];
          outcome.frame.bytes.push_back(host.read8((page_phys & ~64'hFFF) |
                                                   ((desc.buffer + i) & 64'hFFF)));
        end
        outcome.kind = OUT_TX_SENT;
        outcome.counter = CNT_TX_SENT;
        outcome.wb_status = DESC_ST_OK;
        outcome.wb_length = desc.length;
      end
    end
    if (!slot_writable(f, ring, index, outcome.wb_fault_reason)) outcome.writeback = 0;
    ring.next = (index + 1) % ring.size();
    count(f, outcome.counter);
  endfunction

endclass
