// =============================================================================
// hep_top_random.sv : constrained-random top-level regression
// =============================================================================

    // Test bounds, not design limits
    localparam int RANDOM_HELD_BOUND    = 5000;
    localparam int RANDOM_QUIET_BOUND   = 100000;
    localparam int RANDOM_RECORD_BOUND  = 60000;
    localparam int RANDOM_READY_BOUND   = 60000;
    localparam int RANDOM_PRELOAD_LIMIT = 17000;

    // Specified limits
    localparam int FLOW_ENTRIES         = 2 * FLOW_BUCKETS * FLOW_WAYS;
    localparam int FLOW_COMMAND_PERIOD  = 256;

    hep_rand_config   rand_config;
    hep_rand_slot     rand_slots[$];
    int               rand_epoch;
    int               rand_cookie = 1;
    int               rand_resets = 0;
    bit               rand_vlan_used[2][4096];
    bit [63:0]        rand_record_base;
    longint unsigned  rand_checked_counts[NUM_FUNC][NUM_COUNTERS];
    int               rand_starve_kind = 0;
    int               rand_full_results = 0;
    bit               rand_tx_odd_offsets = 0;
    int               rand_ring_uses[string];
    int               rand_ring_size[string];
    hep_rand_phase    rand_phase;
    int               rand_phases[phase_kind_e];
    int               rand_settled[int];

    task run_random(string name, output bit known);
      known = name == "random";
      if (known) random_test();
    endtask

    function void random_note(string text);
      $display("random: cycle %0d epoch %0d: %s", env.vif.cycle, rand_epoch, text);
    endfunction

    // =========================================================================
    // Run
    // =========================================================================

    task random_test();
      int event_cell = -1;
      rand_config = new();
      if (!hep_check::ok(rand_config.randomize(), "run settings do not randomize")) return;
      // +EPOCHS cuts a run short after the same draws. With fewer epochs than
      // drawn, the table preload and the forced reset of the whole block can
      // be left out.
      void'($value$plusargs("EPOCHS=%d", rand_config.epochs));
      random_note(rand_config.describe());
      env.model.tx_read_faults = 1;
      rand_tx_odd_offsets = $test$plusargs("TX_ODD_OFFSETS");
      void'($value$plusargs("EVENT_CELL=%d", event_cell));
      random_knobs();
      rand_phase = new();
      random_bring_up(1);

      for (rand_epoch = 0; rand_epoch < rand_config.epochs; rand_epoch++) begin
        hep_rand_event draw = new();
        draw.active_vfs = rand_slots.size();
        // The seeds of the suite share out the rare events, two each
        if (event_cell >= 0 && rand_epoch < 2) draw.forced_cell = event_cell + rand_epoch;
        void'(draw.randomize());
        // Every run crosses a reset of the whole block
        if (rand_epoch == rand_config.epochs - 3 && rand_resets == 0)
          draw.kind = EVENT_RST_N;
        random_note({"event ", draw.describe()});
        random_epoch(draw);
        if (rand_epoch == rand_config.preload_epoch) random_preload(30);
        if (rand_epoch == rand_config.preload_epoch + 1) random_preload(60);
        if (rand_epoch == rand_config.preload_epoch + 2) random_preload(81);
        if (rand_epoch == rand_config.preload_epoch + 2 || $urandom_range(2) == 0) random_flow_full();
        if (hep_check::errors > 0) break;
      end

      random_note($sformatf("done, %0d resets crossed, %0d flow entries, %0d table-full results",
                            rand_resets, env.model.flow_action.size(), rand_full_results));
      random_note($sformatf("epochs by host latency phase %p, RX overflow %0d, no descriptor %0d",
                            rand_phases, rand_settled[CNT_DROP_OVERFLOW], rand_settled[CNT_DROP_NO_DESC]));
      begin
        int wrapped = 0;
        int most = 0;
        foreach (rand_ring_uses[name]) begin
          int laps = rand_ring_uses[name] / rand_ring_size[name];
          if (laps >= 2) wrapped++;
          if (laps > most) most = laps;
        end
        random_note($sformatf("%0d ring setups, %0d of them wrapped twice or more, at most %0d times",
                              rand_ring_uses.size(), wrapped, most));
      end
    endtask

    task random_knobs();
      env.responder.latency = rand_config.host_latency;
      env.responder.jitter = rand_config.host_jitter;
      env.responder.split_percent = rand_config.split_percent;
      env.monitor.ready_percent = rand_config.pcie_ready_percent;
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.mac_tx[p].ready_percent = rand_config.mac_ready_percent[p];
        env.mac_rx[p].pace = MAC_PACE_LINE_RATE;
      end
      if (rand_config.finite_completion_credits) begin
        env.credits.infinite[CREDIT_CPLH] = 0;
        env.credits.infinite[CREDIT_CPLD] = 0;
      end
    endtask

    // =========================================================================
    // Bring-up of the PF and the VFs
    // =========================================================================

    // Programs everything after enumeration, with fresh tables and buffers
    task random_bring_up(bit full_reset);
      if (full_reset) bring_up(rand_config.num_vfs);
      env.fault_queue_setup(8);
      env.msix_setup(0, 0);
      env.msix_setup(0, 1);
      env.mmio_write(0, 20'h90000, rand_config.completion_timeout);
      rand_record_base = env.host.alloc(4096, 4096, 1);
      foreach (rand_vlan_used[p, v]) rand_vlan_used[p][v] = 0;

      rand_slots.delete();
      rand_failed_slot = null;
      begin
        int functions[$];
        for (int f = 1; f <= rand_config.num_vfs; f++) functions.push_back(f);
        functions.shuffle();
        for (int i = 0; i < rand_config.active_vfs; i++) begin
          hep_rand_slot slot = new();
          slot.func = functions[i];
          slot.setup = new();
          slot.setup.func = slot.func;
          void'(slot.setup.randomize());
          rand_slots.push_back(slot);
        end
      end
      foreach (rand_slots[s]) random_slot_up(rand_slots[s], s);
      random_acl();
      foreach (rand_slots[s]) random_post(rand_slots[s], 0);
      env.flush_writes();
      for (int f = 0; f < NUM_FUNC; f++)
        for (int c = 0; c < NUM_COUNTERS; c++) rand_checked_counts[f][c] = env.model.counters[f][c];
    endtask

    function bit [63:0] align_up(bit [63:0] value, longint unsigned align);
      return (value + align - 1) & ~(64'(align) - 1);
    endfunction

    task random_slot_up(hep_rand_slot slot, int index);
      int f = slot.func;
      hep_rand_vf setup = slot.setup;
      bit [63:0] ring_region = (setup.levels == 1) ? 64'h1_0000 : 64'h10_0000;
      random_note(setup.describe());

      vf_up(f, setup.levels);
      slot.next_iova = (setup.levels == 1) ? 64'h4_0000 : 64'h20_0000;
      slot.rx_pairs.delete();
      slot.rx_base.delete();
      slot.rx_buffer.delete();
      slot.rx_kind.delete();
      slot.rx_page.delete();
      slot.tx_buffer.delete();
      slot.tx_kind.delete();
      slot.vlan_ids.delete();
      slot.keys.delete();
      slot.busy_key.delete();
      slot.up = 1;
      slot.excluded = 0;

      // RX rings on local queues 0 and 1, the TX ring on the pair of queue 0
      for (int r = 0; r < setup.rx_rings; r++) begin
        int q = 4 * index + r;
        bit [63:0] base = env.ring_memory(f, ring_region + 64'(r) * 4096, setup.rx_size_log);
        slot.rx_pairs.push_back(q);
        slot.rx_base.push_back(base);
        slot.rx_length[r] = setup.buffer_bytes;
        env.queue_assign(q, f, r);
        env.ring_setup(q, 0, base, setup.rx_size_log, 1, setup.irq_enable);
        for (int i = 0; i < (1 << setup.rx_size_log); i++) begin
          buffer_kind_e kind;
          page_size_e page;
          slot.rx_buffer[r][i] = random_buffer(slot, 1, setup.buffer_bytes, kind, page);
          slot.rx_kind[r][i] = kind;
          slot.rx_page[r][i] = page;
        end
      end
      slot.tx_pair = slot.rx_pairs[0];
      slot.tx_base = env.ring_memory(f, ring_region + 64'h8000, setup.tx_size_log);
      env.ring_setup(slot.tx_pair, 1, slot.tx_base, setup.tx_size_log, 1, setup.irq_enable);
      env.mmio_write(0, 20'h98000 + 20'(8 * f), setup.tx_port);
      for (int i = 0; i < (1 << setup.tx_size_log); i++) begin
        buffer_kind_e kind;
        page_size_e page;
        slot.tx_buffer[i] = random_buffer(slot, 0, MAX_FRAME_BYTES, kind, page);
        slot.tx_kind[i] = kind;
      end

      // Classification: VLANs on the VF's port, untagged frames to the first VF of a port
      for (int v = 0; v < setup.vlans; v++) begin
        int vlan;
        do vlan = $urandom_range(3999, 1); while (rand_vlan_used[setup.port][vlan]);
        rand_vlan_used[setup.port][vlan] = 1;
        slot.vlan_ids.push_back(12'(vlan));
        env.instance_map(setup.port, vlan, f);
      end
      if (!rand_vlan_used[setup.port][0]) begin
        rand_vlan_used[setup.port][0] = 1;
        slot.vlan_ids.push_back(12'h0);
        env.instance_map(setup.port, 0, f);
      end
      env.default_action(f, setup.default_kind, setup.default_queue);
      for (int k = 0; k < setup.keys; k++) slot.keys.push_back(random_key(f));
    endtask

    // After a reset of the VF alone: PF state survives, VF state is set again
    task random_slot_restart(hep_rand_slot slot);
      int f = slot.func;
      env.enable_function(f);
      env.msix_setup(f, 1);
      foreach (slot.rx_pairs[r])
        env.ring_setup(slot.rx_pairs[r], 0, slot.rx_base[r], slot.setup.rx_size_log, 1,
                       slot.setup.irq_enable);
      env.ring_setup(slot.tx_pair, 1, slot.tx_base, slot.setup.tx_size_log, 1,
                     slot.setup.irq_enable);
      slot.up = 1;
      random_post(slot, 0);
      env.flush_writes();
    endtask

    function flow_key_t random_key(int f);
      flow_key_t key = '0;
      int kind = $urandom_range(9);
      key.func = 7'(f);
      key.ip_v6 = (kind >= 6);
      key.protocol = (kind % 3 == 0) ? 8'd6 : (kind % 3 == 1) ? 8'd17 : (key.ip_v6 ? 8'd58 : 8'd1);
      if (key.ip_v6) begin
        key.src_addr = {$urandom, $urandom, 32'h0, $urandom};
        key.dst_addr = {64'h2001_0DB8_0000_0000, $urandom, $urandom};
      end else begin
        key.src_addr = {96'h0, $urandom};
        key.dst_addr = {96'h0, $urandom};
      end
      key.src_port = $urandom;
      key.dst_port = ($urandom_range(1)) ? 16'($urandom_range(15)) : 16'($urandom);
      if (key.protocol inside {8'd1, 8'd58}) key.dst_port = 0;
      return key;
    endfunction

    // =========================================================================
    // Buffers: page size, offset and the fault each should raise
    // =========================================================================

    // Drawn kind and page size of each buffer, by function and IOVA
    buffer_kind_e     rand_buffer_kind[string];
    page_size_e       rand_buffer_page[string];

    function bit [63:0] random_buffer(hep_rand_slot slot, bit rx, int bytes,
                                      output buffer_kind_e kind, output page_size_e page);
      hep_rand_buffer draw = new();
      int f = slot.func;
      int levels = slot.setup.levels;
      bit [63:0] iova;
      longint unsigned pages;
      draw.levels = levels;
      draw.page_1g = 1;
      draw.rx = rx;
      draw.odd_offsets = rx || rand_tx_odd_offsets;
      void'(draw.randomize());
      kind = draw.kind;
      page = draw.page_size;
      pages = (draw.offset + bytes + 4095) / 4096;

      case (draw.kind)
        BUFFER_MAPPED: begin
          case (draw.page_size)
            PAGE_2M: begin
              bit [63:0] base = align_up(slot.next_iova, 64'h20_0000);
              env.tables[f].map(base, env.host.alloc(64'h20_0000, 64'h20_0000), PAGE_2M);
              iova = base + draw.offset;
              slot.next_iova = base + 64'h20_0000;
            end
            PAGE_1G: begin
              bit [63:0] base = align_up(slot.next_iova, 64'h4000_0000);
              env.tables[f].map(base, env.host.alloc(64'h4000_0000, 64'h4000_0000), PAGE_1G);
              iova = base + draw.offset;
              slot.next_iova = base + 64'h4000_0000;
            end
            default: begin
              iova = align_up(slot.next_iova, 4096) + draw.offset;
              void'(env.tables[f].map_buffer(iova, bytes));
              slot.next_iova = align_up(iova + bytes, 4096);
            end
          endcase
        end
        // Above the reach of the tables, on a boundary of the drawn page size
        BUFFER_OUT_OF_RANGE: begin
          longint unsigned span = (draw.page_size == PAGE_1G) ? 64'h4000_0000 :
                                  (draw.page_size == PAGE_2M) ? 64'h20_0000 : 64'(pages) * 4096;
          iova = (64'h1 << (12 + 9 * levels)) + 64'(span) * $urandom_range(64) + draw.offset;
        end
        default: begin
          // A large page gets a region of its own. A 4 KB page with a failing
          // walk gets its own table page too, so that only this buffer's walk
          // reads the failing entry.
          longint unsigned span = (draw.page_size == PAGE_1G) ? 64'h4000_0000 : 64'h20_0000;
          bit [63:0] base = (draw.page_size == PAGE_4K && draw.kind != BUFFER_WALK_ERROR) ?
                            align_up(slot.next_iova, 4096) : align_up(slot.next_iova, span);
          iova = base + draw.offset;
          if (draw.page_size == PAGE_4K) begin
            // An RX buffer loses write permission and a TX buffer read permission
            if (draw.kind == BUFFER_NO_PERMISSION) void'(env.tables[f].map_buffer(iova, bytes, rx, !rx));
            else if (draw.kind == BUFFER_WALK_ERROR) void'(env.tables[f].map_buffer(iova, bytes));
            slot.next_iova = (draw.kind == BUFFER_WALK_ERROR) ? base + span : align_up(iova + bytes, 4096);
          end else begin
            if (draw.kind != BUFFER_HOLE)
              env.tables[f].map(base, env.host.alloc(span, span), draw.page_size,
                                draw.kind != BUFFER_NO_PERMISSION || rx,
                                draw.kind != BUFFER_NO_PERMISSION || !rx);
            slot.next_iova = base + span;
          end
          if (draw.kind == BUFFER_WALK_ERROR)
            env.host.inject(env.tables[f].entry_address(iova, int'(draw.page_size) + 1, 0), 8,
                            inject_kind_e'($urandom_range(3)));
        end
      endcase
      rand_buffer_kind[$sformatf("%0d %h", f, iova)] = draw.kind;
      rand_buffer_page[$sformatf("%0d %h", f, iova)] = draw.page_size;
      return iova;
    endfunction

    // =========================================================================
    // Descriptors
    // =========================================================================

    // Posts every free RX slot and up to tx_count TX descriptors
    task random_post(hep_rand_slot slot, int tx_count);
      int f = slot.func;
      foreach (slot.rx_pairs[r]) begin
        int q = slot.rx_pairs[r];
        hep_ring_model ring = env.model.rx_ring[q];
        int size = ring.size();
        int tail = ring.tail;
        int stop = (ring.next + size - 1) % size;
        if (tail == stop) continue;
        while (tail != stop) begin
          env.write_descriptor(f, slot.rx_base[r], tail, slot.rx_buffer[r][tail], slot.rx_length[r]);
          tail = (tail + 1) % size;
        end
        env.ring_tail(q, 0, tail);
      end

      if (tx_count > 0) begin
        hep_ring_model ring = env.model.tx_ring[slot.tx_pair];
        int size = ring.size();
        int tail = ring.tail;
        int free_slots = (ring.next + size - 1 - tail) % size;
        if (tx_count > free_slots) tx_count = free_slots;
        for (int i = 0; i < tx_count; i++) begin
          random_tx_descriptor(slot, tail);
          tail = (tail + 1) % size;
        end
        if (tx_count > 0) env.ring_tail(slot.tx_pair, 1, tail);
      end
    endtask

    // A host frame in the buffer of TX descriptor index, with its length and failure
    task random_tx_descriptor(hep_rand_slot slot, int index);
      int f = slot.func;
      hep_rand_tx draw = new();
      bit [63:0] buffer = slot.tx_buffer[index];
      int length;
      void'(draw.randomize());
      length = draw.length;
      if (draw.bad_length) length = ($urandom_range(1)) ? 0 : MAX_FRAME_BYTES + 1 + $urandom_range(100);
      if (slot.tx_kind[index] == BUFFER_MAPPED && length > 0 && length <= MAX_FRAME_BYTES) begin
        hep_rand_frame content = new();
        bit [63:0] phys[$];
        hep_fault fault;
        content.vlan = 12'($urandom_range(4095, 1));
        content.keyed = 0;
        content.fixed_length = length;
        content.sound_only = 1;
        void'(content.randomize());
        fault = env.model.translate_range(f, buffer, length, ACCESS_READ, phys);
        if (fault == null) begin
          for (int i = 0; i < length; i++) begin
            int page = int'(((buffer & 64'hFFF) + i) >> 12);
            env.host.write8((phys[page] & ~64'hFFF) | ((buffer + i) & 64'hFFF),
                            content.frame.bytes[i]);
          end
          if (draw.read_error) begin
            bit [63:0] start = (phys[0] & ~64'hFFF) | (buffer & 64'hFFF);
            env.host.inject(start, length, draw.error_kind, 1);
          end
        end
      end
      env.write_descriptor(f, slot.tx_base, index, buffer, length);
    endtask

    // =========================================================================
    // ACL rules
    // =========================================================================

    task random_acl();
      for (int i = 0; i < rand_config.acl_rules; i++) begin
        hep_rand_acl draw = new();
        bit [63:0] value[5] = '{default: 0};
        bit [63:0] mask[5] = '{default: 0};
        int rule = $urandom_range(ACL_RULES - 1);
        void'(draw.randomize());
        if (draw.match_function) begin
          value[0][6:0] = 7'(rand_slots[$urandom_range(rand_slots.size() - 1)].func);
          mask[0][6:0] = '1;
        end
        if (draw.match_protocol) begin
          value[0][23:16] = draw.protocol;
          mask[0][23:16] = '1;
        end
        if (draw.match_port) begin
          value[0][63:48] = draw.port;
          mask[0][63:48] = '1;
        end
        env.acl_commit(rule, value, mask, draw.kind, draw.local_queue, draw.valid);
      end
    endtask

    // =========================================================================
    // Epoch: traffic, commands and side requests, then a check and an event
    // =========================================================================

    task random_epoch(hep_rand_event draw);
      hep_rand_slot flr_slot = null;
      bit flr_reads = $urandom_range(1);
      bit busy_global = draw.traffic == TRAFFIC_BUSY &&
                        draw.kind inside {EVENT_PF_FLR, EVENT_HOT_RESET, EVENT_RST_N};

      if (draw.kind == EVENT_VF_FLR && draw.traffic == TRAFFIC_BUSY) flr_slot = rand_slots[draw.target];
      if ($urandom_range(3) == 0) random_arm_descriptor_failure(flr_slot);
      random_phase_begin();
      foreach (rand_slots[s]) random_post(rand_slots[s], $urandom_range(8, 3));
      foreach (rand_slots[s]) begin
        rand_slots[s].busy_key.delete();
        for (int k = 0; k < 3; k++)
          rand_slots[s].busy_key[$urandom_range(rand_slots[s].keys.size() - 1)] = 1;
      end
      if ($urandom_range(2) == 0) random_remap();
      env.flush_writes();
      random_expect_ring_stop();

      fork
        random_traffic();
        random_commands(flr_slot);
        random_side(flr_slot);
        if (flr_slot != null) begin
          if (flr_reads) random_vf_flr_reads(flr_slot);
          else random_vf_flr_busy(flr_slot);
        end
        if (draw.kind == EVENT_NUMVFS_WRITE && draw.traffic == TRAFFIC_BUSY)
          random_numvfs_write(TRAFFIC_BUSY);
      join

      if (busy_global) begin
        random_phase_end();
        random_global_reset(draw.kind, 1);
        return;
      end
      random_checkpoint();
      random_phase_end();
      if ($urandom_range(2) == 0) random_overflow_burst();
      random_restart_failed_ring();
      if ($urandom_range(2) == 0) random_quiet_invalidation();
      case (draw.kind)
        EVENT_VF_FLR: if (flr_slot == null) begin
          coverage.sample_reset(EVENT_VF_FLR, TRAFFIC_IDLE);
          random_vf_flr(rand_slots[draw.target]);
        end
        EVENT_PF_FLR,
        EVENT_HOT_RESET,
        EVENT_RST_N:           random_global_reset(draw.kind, 0);
        EVENT_VF_ENABLE_CYCLE: random_vf_enable_cycle(draw.traffic);
        EVENT_NUMVFS_WRITE:    if (draw.traffic == TRAFFIC_IDLE) random_numvfs_write(TRAFFIC_IDLE);
        default: ;
      endcase
    endtask

    // =========================================================================
    // Frames
    // =========================================================================

    task random_traffic();
      int count = rand_config.frames_per_epoch;
      for (int i = 0; i < count; i++) begin
        hep_rand_frame draw = new();
        hep_rand_slot slot = null;
        int port;
        if ($urandom_range(99) < 90) begin
          slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
          if (slot.excluded) slot = null;
        end
        if (slot != null) begin
          int key_index = $urandom_range(slot.keys.size() - 1);
          port = slot.setup.port;
          draw.vlan = slot.vlan_ids[$urandom_range(slot.vlan_ids.size() - 1)];
          draw.keyed = $urandom_range(1) && !slot.busy_key.exists(key_index);
          draw.key = slot.keys[key_index];
        end else begin
          port = $urandom_range(1);
          draw.vlan = 12'($urandom_range(4095, 4000));
          draw.keyed = 0;
        end
        if (!draw.randomize()) begin
          hep_check::fail("frame does not randomize");
          continue;
        end
        coverage.sample_shape(draw);
        if (rand_phase.paced) random_buffer_room(port, draw.frame.length());
        while (env.mac_rx[port].queue.size() >= 2) env.wait_cycles(1);
        rand_in_buffer[port].push_back(env.send_frame(port, draw.frame));
        if (rand_phase.paced) env.wait_cycles($urandom_range(draw.frame.length() / 40 + 8, 1));
      end
    endtask

    // The model cannot know when a port's packet buffer fills, so a frame is
    // sent only while the frames that may still hold blocks of that port leave
    // room for it within half of the buffer
    localparam int RANDOM_BUFFER_BLOCKS = 128;
    localparam int RANDOM_VERDICT_CYCLES = 400;

    hep_outcome rand_in_buffer[NUM_PORTS][$];

    task random_buffer_room(int port, int length);
      longint unsigned start = env.vif.cycle;
      forever begin
        int blocks = (length + 255) / 256;
        for (int i = rand_in_buffer[port].size() - 1; i >= 0; i--) begin
          if (random_left_buffer(rand_in_buffer[port][i])) rand_in_buffer[port].delete(i);
          else blocks += (rand_in_buffer[port][i].frame.length() + 255) / 256;
        end
        if (blocks <= RANDOM_BUFFER_BLOCKS || env.vif.cycle > start + RANDOM_QUIET_BOUND) return;
        env.wait_cycles(16);
      end
    endtask

    // A frame has left the buffer once its descriptor is written back, once it
    // is seen on the other port, or a while after its end for a drop
    function bit random_left_buffer(hep_outcome outcome);
      hep_frame frame = outcome.frame;
      if (frame.sof_cycle == 0) return 0;
      if (outcome.pair >= 0 && outcome.index >= 0) begin
        hep_ring_model ring = env.model.rx_ring[outcome.pair];
        if (!ring.used.exists(outcome.index) || ring.used[outcome.index] != outcome) return 1;
        return env.board.written_back(outcome.func, ring, outcome.index) ||
               env.board.ring_slot_phys(outcome.func, ring, outcome.index) == 0;
      end
      if (outcome.kind == OUT_FORWARD) begin
        foreach (env.mac_tx[1 - outcome.port].received[r])
          if (frame.same_bytes(env.mac_tx[1 - outcome.port].received[r].bytes)) return 1;
        return 0;
      end
      return env.vif.cycle > frame.sof_cycle + frame.length() / 64 + RANDOM_VERDICT_CYCLES;
    endfunction

    // =========================================================================
    // Flow commands, at least the specified period apart during traffic
    // =========================================================================

    task random_commands(hep_rand_slot avoid);
      int count = $urandom_range(12, 4);
      int pending[int];
      string names[int][$];
      for (int i = 0; i < count; i++) begin
        hep_rand_flow draw = new();
        hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
        flow_key_t key;
        int window;
        string name;
        if (slot == avoid || slot.excluded) continue;
        void'(draw.randomize());
        window = draw.vf_window ? slot.func : 0;
        if ($urandom_range(9) < 6 && slot.busy_key.size() > 0) begin
          int keys[$];
          foreach (slot.busy_key[k]) keys.push_back(k);
          key = slot.keys[keys[$urandom_range(keys.size() - 1)]];
        end else begin
          key = random_key(slot.func);
        end
        if (draw.absent_function) key.func = 7'(rand_config.num_vfs + 1 + $urandom_range(NUM_VF - rand_config.num_vfs - 1));
        name = $sformatf("%h", key);
        random_flow_command(window, key, draw.kind, draw.local_queue, draw.op, name);
        pending[window] = pending.exists(window) ? pending[window] + 1 : 1;
        if (pending[window] >= FLOW_RESULT_DEPTH) begin
          random_flow_results(window, pending[window]);
          pending.delete(window);
        end
        env.wait_cycles($urandom_range(3 * FLOW_COMMAND_PERIOD, FLOW_COMMAND_PERIOD));
      end
      foreach (pending[window]) random_flow_results(window, pending[window]);
    endtask

    // Names of the keys of queued commands, by window, for table-full results
    string flow_pending_names[int][$];

    task random_flow_command(int window, flow_key_t key, action_kind_e kind, int local_queue,
                             flow_op_e op, string name);
      env.flow_queue(window, key, kind, local_queue, op, 16'(rand_cookie++));
      flow_pending_names[window].push_back(name);
      coverage.sample_flow_command(op, env.model.flow_action.size() * 100 / FLOW_ENTRIES);
    endtask

    // Pops count results of a window with reads in flight together, and compares
    // them in order with the model. A table-full result is taken only where
    // both buckets of the key may be full.
    task random_flow_results(int window, int count);
      bit [19:0] offset = ((window == 0) ? 20'h40000 : 20'h00200) + 20'h40;
      int seen = 0;
      longint unsigned start = env.vif.cycle;
      while (seen < count && env.vif.cycle < start + 20000) begin
        int tags[$];
        for (int i = 0; i < count - seen && i < NP_REQ_MAX; i++) begin
          int tag = env.rc.allocate_tag();
          env.rc.send(hep_tlp::mem_read(env.bar_address(window, offset), 8, env.rc.requester_id,
                                        8'(tag)));
          tags.push_back(tag);
        end
        foreach (tags[i]) begin
          hep_tlp completion;
          bit [63:0] result = 0;
          env.rc.wait_completion(tags[i], env.completion_timeout, completion);
          if (!hep_check::ok(completion != null && completion.status == 0 &&
                             completion.data.size() >= 8,
                             $sformatf("FC_RESULT read of window %0d not completed", window)))
            return;
          for (int b = 0; b < 8; b++) result[8*b +: 8] = completion.data[b];
          if (!result[63]) continue;
          seen++;
          if (!hep_check::ok(env.model.flow_results[window].size() > 0,
                             $sformatf("flow result cookie %0h of window %0d not expected",
                                       result[31:16], window)))
            continue;
          begin
            bit [31:0] expected = env.model.flow_results[window].pop_front();
            string name = flow_pending_names[window].size() > 0 ?
                          flow_pending_names[window].pop_front() : "";
            hep_check::equal(result[31:16], expected[31:16],
                             $sformatf("flow result cookie of window %0d", window));
            if (result[2:0] == FLOW_RES_FULL && expected[2:0] == FLOW_RES_INSERTED &&
                expected[3]) begin
              rand_full_results++;
              env.model.flow_refused(name);
            end else begin
              hep_check::equal(result[2:0], expected[2:0],
                               $sformatf("flow result code of cookie %0h in window %0d",
                                         result[31:16], window));
            end
            coverage.sample_flow_result(int'(result[2:0]),
                                        env.model.flow_action.size() * 100 / FLOW_ENTRIES);
          end
        end
        if (seen < count) env.wait_cycles(32);
      end
      hep_check::equal(seen, count, $sformatf("flow results of window %0d", window));
    endtask

    // Inserts through the PF window in groups of eight until the table holds
    // percent of its entries, in three steps so that epochs run at each load
    flow_key_t        rand_preload_keys[$];

    task random_preload(int percent);
      int target = FLOW_ENTRIES * percent / 100;
      int issued = 0;
      longint unsigned start = env.vif.cycle;
      random_note($sformatf("preload from %0d entries", env.model.flow_action.size()));
      while (env.model.flow_action.size() < target && issued < RANDOM_PRELOAD_LIMIT &&
             hep_check::errors == 0) begin
        random_preload_group();
        issued += 2 * FLOW_RESULT_DEPTH;
      end
      random_note($sformatf("preload done, %0d entries (%0d%%) after %0d inserts in %0d cycles, %0d table-full results",
                            env.model.flow_action.size(),
                            env.model.flow_action.size() * 100 / FLOW_ENTRIES, issued,
                            env.vif.cycle - start, rand_full_results));
      hep_check::ok(env.model.flow_action.size() >= target,
                    $sformatf("flow table loaded to %0d entries only", env.model.flow_action.size()));
      random_preload_probe();
    endtask

    // After a preload step, a delete of a preloaded key, a delete of a key never
    // inserted and an insert for a function that does not exist, so that each
    // load step meets these results
    task random_preload_probe();
      flow_key_t present;
      flow_key_t absent;
      flow_key_t denied;
      bit found = 0;
      foreach (rand_preload_keys[k])
        if (env.model.flow_action.exists($sformatf("%h", rand_preload_keys[k]))) begin
          present = rand_preload_keys[k];
          found = 1;
        end
      if (!found) return;
      absent = random_key(present.func);
      denied = random_key(present.func);
      denied.func = 7'(rand_config.num_vfs + 1 + $urandom_range(NUM_VF - rand_config.num_vfs - 1));
      random_flow_command(0, present, ACT_DROP, 0, FLOW_OP_DELETE, $sformatf("%h", present));
      random_flow_command(0, absent, ACT_DROP, 0, FLOW_OP_DELETE, $sformatf("%h", absent));
      random_flow_command(0, denied, ACT_DROP, 0, FLOW_OP_INSERT, $sformatf("%h", denied));
      env.wait_cycles(64);
      random_flow_results(0, 3);
    endtask

    // Eight inserts through the PF window and eight through a VF's own, which
    // fill the command FIFO. The inserts of a window share addresses and action,
    // so that only FC_KEY and FC_GO are written for each after the first.
    task random_preload_group();
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      int windows[2] = '{0, slot.func};
      foreach (windows[w]) begin
        flow_key_t key = random_key(slot.func);
        bit [19:0] base = (windows[w] == 0) ? 20'h40000 : 20'h00200;
        bit [63:0] words[5];
        hep_ref_model::words_of_key(key, words);
        for (int i = 1; i < 5; i++) env.mmio_write(windows[w], base + 20'(8 * i), words[i]);
        env.mmio_write(windows[w], base + 20'h28, ($urandom_range(2) << 8) | $urandom_range(2));
        for (int i = 0; i < FLOW_RESULT_DEPTH; i++) begin
          if (windows[w] == 0) key.func = 7'($urandom_range(rand_config.num_vfs, 1));
          key.src_port = $urandom;
          key.dst_port = $urandom;
          hep_ref_model::words_of_key(key, words);
          env.mmio_write(windows[w], base, words[0]);
          env.mmio_write(windows[w], base + 20'h30, {32'h0, 16'(rand_cookie++), 14'h0, FLOW_OP_INSERT});
          flow_pending_names[windows[w]].push_back($sformatf("%h", key));
          coverage.sample_flow_command(FLOW_OP_INSERT, env.model.flow_action.size() * 100 / FLOW_ENTRIES);
          rand_preload_keys.push_back(key);
          if (rand_preload_keys.size() > 2 * FLOW_RESULT_DEPTH) void'(rand_preload_keys.pop_front());
        end
      end
      env.wait_cycles(64);
      foreach (windows[w]) random_flow_results(windows[w], FLOW_RESULT_DEPTH);
    endtask

    // =========================================================================
    // Side requests during traffic
    // =========================================================================

    task random_side(hep_rand_slot avoid);
      int steps = $urandom_range(4, 2);
      for (int i = 0; i < steps; i++) begin
        env.wait_cycles($urandom_range(1500, 100));
        case ($urandom_range(3))
          0: random_invalidate_pinned(avoid);
          1: random_mailbox(avoid);
          2: random_snapshot();
          default: random_starve();
        endcase
      end
    endtask

    // Credits of one kind held back for a while, kinds in turn
    task random_starve();
      int kinds[3] = '{CREDIT_PH, CREDIT_NPH, CREDIT_CPLH};
      int kind = kinds[rand_starve_kind % 3];
      int cycles = $urandom_range(800, 200);
      rand_starve_kind++;
      random_note($sformatf("credit kind %0d starved for %0d cycles", kind, cycles));
      env.credits.starve(kind, 1);
      env.credits.starve(kind + 1, 1);
      env.wait_cycles(cycles);
      env.credits.starve(kind, 0);
      env.credits.starve(kind + 1, 0);
      coverage.sample_credit_stall(kind);
    endtask

    // Received frames not yet settled that settling may still count on row f
    // under counter c. Any of them may be dropped under RX overflow on its
    // verdict's row, or on the PF row at the port's frame limit, and a frame
    // with a deliver verdict may take another descriptor's outcome.
    function longint unsigned random_open_allowance(int f, int c);
      longint unsigned count = 0;
      foreach (env.model.outcomes[i]) begin
        hep_outcome outcome = env.model.outcomes[i];
        if (!outcome.rx || !outcome.open || outcome.kind == OUT_ABORTED ||
            outcome.counter == CNT_DROP_MAC_ERROR)
          continue;
        if (outcome.func == f && int'(outcome.counter) == c) continue;
        if (c == CNT_DROP_OVERFLOW) begin
          if (outcome.func == f || f == 0) count++;
        end else if (outcome.func == f && outcome.deliver_verdict &&
                     c inside {CNT_RX_DELIVERED, CNT_DROP_NO_DESC, CNT_DROP_NOT_PRESENT,
                               CNT_DROP_PERMISSION, CNT_DROP_OUT_OF_RANGE, CNT_DROP_READ_ERROR,
                               CNT_DROP_VF_DISABLED}) begin
          count++;
        end
      end
      return count;
    endfunction

    // Snapshot of a row between the counts checked last and the model's
    // counts, with the frames still open to settling on top
    task random_snapshot();
      int f = ($urandom_range(3) == 0) ? 0 : rand_slots[$urandom_range(rand_slots.size() - 1)].func;
      longint unsigned values[NUM_COUNTERS];
      bit done;
      env.snapshot(f, values, done);
      if (!done) return;
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        longint unsigned unsettled = random_open_allowance(f, c);
        longint unsigned high = env.model.counters[f][c] + unsettled;
        hep_check::ok(values[c] >= rand_checked_counts[f][c] && values[c] <= high,
                      $sformatf("snapshot of row %0d counter %0d reads %0d, outside %0d to %0d with %0d frames open",
                                f, c, values[c], rand_checked_counts[f][c], high, unsettled));
        if (values[c] > env.model.counters[f][c] && values[c] <= high)
          random_note($sformatf("snapshot of row %0d counter %0d reads %0d, %0d above the model, within %0d open frames",
                                f, c, values[c], values[c] - env.model.counters[f][c], unsettled));
      end
    endtask

    task random_mailbox(hep_rand_slot avoid);
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      hep_rand_message draw = new();
      int f = slot.func;
      bit [19:0] pf_side = 20'h08000 + 20'(128 * f);
      bit [63:0] value;
      if (slot == avoid || slot.excluded) return;
      void'(draw.randomize());
      if (!draw.from_vf) begin
        for (int i = 0; i < 4; i++) env.mmio_write(0, pf_side + 20'(8 * i), draw.words[i]);
        env.mmio_write(0, pf_side + 20'h40, 1);
        for (int i = 0; i < 4; i++) begin
          env.mmio_read(f, 20'h0100 + 20'(8 * i), value);
          hep_check::equal(value, env.model.pf_message[f][i], $sformatf("VF %0d PF_MSG[%0d]", f, i));
        end
        env.mmio_read(f, 20'h0140, value);
        hep_check::equal(value[1:0], {env.model.vf_to_pf_pending[f], env.model.pf_to_vf_pending[f]},
                         $sformatf("VF %0d MBX_CTRL", f));
        if (draw.clear_after) env.mmio_write(f, 20'h0140, 1);
      end else begin
        bit [63:0] pending = 0;
        for (int i = 0; i < 4; i++) env.mmio_write(f, 20'h0120 + 20'(8 * i), draw.words[i]);
        env.mmio_write(f, 20'h0140, 2);
        for (int i = 0; i < 4; i++) begin
          env.mmio_read(0, pf_side + 20'h20 + 20'(8 * i), value);
          hep_check::equal(value, env.model.vf_message[f][i], $sformatf("PF view of VF %0d VF_MSG[%0d]", f, i));
        end
        for (int v = 1; v <= NUM_VF; v++) pending[v - 1] = env.model.vf_to_pf_pending[v];
        env.mmio_read(0, 20'h00020, value);
        hep_check::equal(value, pending, "MBX_PENDING");
        if (draw.clear_after) env.mmio_write(0, pf_side + 20'h40, 2);
      end
    endtask

    // =========================================================================
    // Invalidations
    // =========================================================================

    // A buffer of an RX ring, translated and mapped with 4 KB pages or larger
    function bit random_mapped_buffer(hep_rand_slot slot, output int ring, output int index);
      for (int tries = 0; tries < 32; tries++) begin
        ring = $urandom_range(slot.rx_pairs.size() - 1);
        index = $urandom_range((1 << slot.setup.rx_size_log) - 1);
        if (slot.rx_kind[ring][index] == BUFFER_MAPPED) return 1;
      end
      return 0;
    endfunction

    task random_invalidation(int f, inval_scope_e scope, bit [63:0] start, longint unsigned bytes,
                             bit pinned);
      bit [31:0] cookie = 32'(rand_cookie++) | 32'hA000_0000;
      bit [63:0] record = rand_record_base + 8 * (cookie % 512);
      int target = (scope == INVAL_NO_FUNCTION) ? 0 : f;
      int index;
      longint unsigned issued = env.vif.cycle;
      case (scope)
        INVAL_PAGE:  env.invalidate(target, 0, start & ~64'hFFF, 0, cookie, record);
        INVAL_RANGE: env.invalidate(target, 1, start & ~64'hFFF,
                                    align_up((start & 64'hFFF) + bytes, 4096), cookie, record);
        default:     env.invalidate(target, 2, 0, 0, cookie, record);
      endcase
      env.wait_record(record, cookie, RANDOM_RECORD_BOUND, index);
      coverage.sample_invalidation(scope, pinned);
      random_note($sformatf("invalidation %s of VF %0d at %h done in %0d cycles%s", scope.name(),
                            target, start, env.vif.cycle - issued, pinned ? " under traffic" : ""));
    endtask

    // Mapping kept, issued while frames may be using the pages
    task random_invalidate_pinned(hep_rand_slot avoid);
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      hep_rand_inval draw = new();
      int ring;
      int index;
      if (slot == avoid || slot.excluded) return;
      if (!random_mapped_buffer(slot, ring, index)) return;
      draw.pinned = 1;
      void'(draw.randomize());
      random_invalidation(slot.func, draw.scope, slot.rx_buffer[ring][index],
                          slot.rx_length[ring], 1);
    endtask

    // At a quiet point, with no page moved, in any scope
    task random_quiet_invalidation();
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      hep_rand_inval draw = new();
      int ring;
      int index;
      if (slot.excluded || !slot.up) return;
      if (!random_mapped_buffer(slot, ring, index)) return;
      void'(draw.randomize());
      random_invalidation(slot.func, draw.scope, slot.rx_buffer[ring][index], slot.rx_length[ring], 0);
    endtask

    // At a quiet point: a 4 KB page of a buffer moved to a new physical page,
    // then invalidated, so that the next frame into it must land in the new page
    task random_remap();
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      hep_rand_inval draw = new();
      int ring;
      int index;
      bit [63:0] buffer;
      bit [63:0] page;
      bit [63:0] old_phys;
      bit [63:0] new_phys;
      walk_result_t walk;
      if (!random_mapped_buffer(slot, ring, index)) return;
      if (slot.rx_page[ring][index] != PAGE_4K) return;
      draw.remap = 1;
      void'(draw.randomize());
      buffer = slot.rx_buffer[ring][index];
      page = buffer & ~64'hFFF;
      walk = hep_page_table::walk(env.host, env.tables[slot.func].root, env.tables[slot.func].levels,
                                  page, ACCESS_WRITE, 1);
      if (walk.status != XL_OK) return;
      old_phys = walk.phys;
      new_phys = env.host.alloc(4096);
      env.tables[slot.func].map(page, new_phys, PAGE_4K);
      random_invalidation(slot.func, draw.scope, buffer, slot.rx_length[ring], 0);
      random_note($sformatf("VF %0d page %h moved from %h to %h", slot.func, page, old_phys, new_phys));
    endtask

    // =========================================================================
    // Host latency phases
    // =========================================================================

    // Walks or descriptor reads of some VFs, or every read, take up to 10 us in
    // an epoch. The completion timeout is raised above the slow latency so that
    // no slow read times out.
    localparam int RANDOM_SETTLE_QUIET = 1000;

    task random_phase_begin();
      rand_phase = new();
      void'(rand_phase.randomize());
      rand_phases[rand_phase.kind]++;
      env.settle_quiet = RANDOM_SETTLE_QUIET;
      env.lost_read_wait = rand_config.completion_timeout + RANDOM_SETTLE_QUIET;
      random_note({"phase ", rand_phase.describe()});
      if (rand_phase.kind == PHASE_NORMAL) return;
      env.mmio_write(0, 20'h90000, rand_config.completion_timeout + rand_phase.latency +
                                   rand_config.host_jitter);
      env.lost_read_wait = rand_config.completion_timeout + rand_phase.latency +
                           rand_config.host_jitter + RANDOM_SETTLE_QUIET;
      if (rand_phase.kind == PHASE_SLOW_HOST) env.responder.latency = rand_phase.latency;
      foreach (rand_slots[s]) begin
        hep_rand_slot slot = rand_slots[s];
        if (!rand_phase.slow_function(s) || !slot.up) continue;
        // Unpaced, a slow VF also gets a small PB_CAP, so that its share runs out
        if (!rand_phase.paced)
          env.mmio_write(0, (slot.setup.port ? 20'hA8000 : 20'hA0000) + 20'(8 * slot.func),
                         $urandom_range(64, 8));
        if (rand_phase.kind == PHASE_SLOW_HOST) begin
          if (!rand_phase.paced) random_note($sformatf("VF %0d with a small PB_CAP", slot.func));
          continue;
        end
        if (rand_phase.kind == PHASE_SLOW_WALKS) begin
          foreach (env.tables[slot.func].table_pages[t])
            env.responder.slow_range(env.tables[slot.func].table_pages[t], 4096, rand_phase.latency);
        end else begin
          foreach (slot.rx_pairs[r]) random_slow_ring(slot.func, env.model.rx_ring[slot.rx_pairs[r]]);
          random_slow_ring(slot.func, env.model.tx_ring[slot.tx_pair]);
        end
        random_note($sformatf("VF %0d slow", slot.func));
      end
    endtask

    function void random_slow_ring(int f, hep_ring_model ring);
      for (int index = 0; index < ring.size(); index += 256) begin
        bit [63:0] slot = env.board.ring_slot_phys(f, ring, index);
        if (slot != 0) env.responder.slow_range(slot, 16 * ((ring.size() < 256) ? ring.size() : 256),
                                                rand_phase.latency);
      end
    endfunction

    task random_phase_end();
      if (rand_phase.kind == PHASE_NORMAL) return;
      if (!rand_phase.paced)
        foreach (rand_slots[s])
          env.mmio_write(0, (rand_slots[s].setup.port ? 20'hA8000 : 20'hA0000) +
                            20'(8 * rand_slots[s].func), 256);
      env.responder.clear_slow();
      env.responder.latency = rand_config.host_latency;
      env.mmio_write(0, 20'h90000, rand_config.completion_timeout);
      rand_phase.kind = PHASE_NORMAL;
      rand_phase.paced = 1;
    endtask

    // =========================================================================
    // Checks at a quiet point
    // =========================================================================

    task random_checkpoint();
      random_quiet();
      env.settle_rx();
      foreach (env.model.outcomes[i])
        if (env.model.outcomes[i].rx && env.model.outcomes[i].deliver_verdict) begin
          rand_settled[int'(env.model.outcomes[i].counter)]++;
          coverage.sample_settled(rand_phase.kind, env.model.outcomes[i].counter);
        end
      sample_coverage_ports();
      begin
        int errors_before = hep_check::errors;
        env.board.check_ports();
        if (hep_check::errors > errors_before) random_report_tx_reads();
      end
      env.board.check_rings();
      void'(env.board.check_messages());
      env.board.check_faults();
      env.check_counters();
      foreach (rand_slots[s]) begin
        hep_rand_slot slot = rand_slots[s];
        foreach (slot.rx_pairs[r]) begin
          int q = slot.rx_pairs[r];
          expect_register(0, 20'h20000 + 20'(64 * q) + 20'h10, env.model.rx_ring[q].next, 64'hFFF,
                          $sformatf("RX_HEAD of pair %0d", q));
        end
        expect_register(0, 20'h20000 + 20'(64 * slot.tx_pair) + 20'h30,
                        env.model.tx_ring[slot.tx_pair].next, 64'hFFF,
                        $sformatf("TX_HEAD of pair %0d", slot.tx_pair));
      end
      expect_register(0, 20'h30018, env.model.fq_tail, 64'hFFF, "FQ_TAIL");
      random_retire();
      random_note($sformatf("checked, %0d errors so far", hep_check::errors));
    endtask

    // Waits for every expected effect, and names what is missing at the bound
    task random_quiet();
      int errors_before = hep_check::errors;
      env.wait_quiet(RANDOM_QUIET_BOUND);
      if (hep_check::errors == errors_before) return;
      for (int p = 0; p < NUM_PORTS; p++)
        $display("  port %0d: %0d frames received, %0d expected", p, env.mac_tx[p].received.size(),
                 env.board.expected_on_port(p));
      foreach (env.model.rx_ring[q]) begin
        hep_ring_model rings[2] = '{env.model.rx_ring[q], env.model.tx_ring[q]};
        foreach (rings[t])
          if (!env.board.ring_complete(q, rings[t]))
            foreach (rings[t].used[index])
              if (!env.board.written_back(env.model.qmap_func[q], rings[t], index))
                random_report_stuck(q, t, index, rings[t].used[index]);
      end
      $display("  host reads pending %0d, tags in use by the monitor %0d", env.responder.pending.size(),
               env.rc.waiting.size());
    endtask

    // A descriptor without writeback, with the last host reads of its slot and buffer
    function void random_report_stuck(int q, bit tx, int index, hep_outcome outcome);
      int f = env.model.qmap_func[q];
      hep_ring_model ring = tx ? env.model.tx_ring[q] : env.model.rx_ring[q];
      bit [63:0] slot = env.board.ring_slot_phys(f, ring, index);
      longint slot_read = -1;
      longint data_read = -1;
      foreach (env.monitor.read_log[r]) begin
        hep_tlp read = env.monitor.read_log[r];
        bit [63:0] start = read.first_byte();
        if (slot >= start && slot < start + read.request_bytes()) slot_read = read.cycle;
        foreach (outcome.phys[p])
          if ((start >> 12) == (outcome.phys[p] >> 12)) data_read = read.cycle;
      end
      $display("  %s pair %0d descriptor %0d not written back, slot read at cycle %0d, data read at cycle %0d: %s",
               tx ? "TX" : "RX", q, index, slot_read, data_read, outcome.describe());
    endfunction

    // Compared outcomes and records leave the model, and the fault queue is read
    task random_retire();
      foreach (rand_slots[s]) begin
        hep_rand_slot slot = rand_slots[s];
        string name;
        foreach (slot.rx_pairs[r]) begin
          name = $sformatf("RX %0d of VF %0d at %0d", slot.rx_pairs[r], slot.func, rand_resets);
          rand_ring_uses[name] += env.model.rx_ring[slot.rx_pairs[r]].used.size();
          rand_ring_size[name] = env.model.rx_ring[slot.rx_pairs[r]].size();
        end
        name = $sformatf("TX %0d of VF %0d at %0d", slot.tx_pair, slot.func, rand_resets);
        rand_ring_uses[name] += env.model.tx_ring[slot.tx_pair].used.size();
        rand_ring_size[name] = env.model.tx_ring[slot.tx_pair].size();
      end
      env.model.forget_history();
      for (int p = 0; p < NUM_PORTS; p++) rand_in_buffer[p].delete();
      for (int p = 0; p < NUM_PORTS; p++) env.mac_tx[p].received.delete();
      env.board.messages_from = env.monitor.link_order;
      env.board.faults_from = env.monitor.link_order;
      env.mmio_write(0, 20'h30010, env.model.fq_tail);
      for (int f = 0; f < NUM_FUNC; f++)
        for (int c = 0; c < NUM_COUNTERS; c++) rand_checked_counts[f][c] = env.model.counters[f][c];
    endtask

    function void sample_coverage_ports();
      // A buffer counts once a transfer has translated it
      foreach (env.model.outcomes[i]) begin
        hep_outcome outcome = env.model.outcomes[i];
        string name = $sformatf("%0d %h", outcome.func, outcome.buffer);
        if (outcome.index < 0 || !rand_buffer_kind.exists(name)) continue;
        if (outcome.kind == OUT_ABORTED || outcome.counter == CNT_DROP_OVERFLOW) continue;
        if (outcome.fault == null && outcome.phys.size() == 0) continue;
        coverage.sample_buffer(rand_buffer_page[name], rand_buffer_kind[name]);
      end
      foreach (env.model.outcomes[i])
        if (env.model.outcomes[i].frame != null &&
            env.model.outcomes[i].kind inside {OUT_FORWARD, OUT_DELIVER, OUT_DROP}) begin
          coverage.sample_outcome(env.model.outcomes[i]);
          coverage.sample_outcome_port(env.model.outcomes[i]);
          if (env.model.outcomes[i].kind == OUT_DELIVER)
            coverage.sample_page(env.model.translate(env.model.outcomes[i].func,
                                                     env.model.outcomes[i].buffer,
                                                     ACCESS_WRITE).page_size);
        end
    endfunction

    // Reads of every TX frame, printed when a port shows a frame the model does not send
    function void random_report_tx_reads();
      foreach (env.model.outcomes[i]) begin
        hep_outcome outcome = env.model.outcomes[i];
        if (outcome.kind != OUT_TX_SENT) continue;
        $display("  TX outcome frame %0d len %0d func %0d buffer %h phys %p", outcome.frame.id,
                 outcome.frame.length(), outcome.func, outcome.buffer, outcome.phys);
        foreach (env.monitor.read_log[r]) begin
          hep_tlp read = env.monitor.read_log[r];
          foreach (outcome.phys[p])
            if ((read.first_byte() >> 12) == (outcome.phys[p] >> 12))
              $display("    read %h of %0d bytes tag %0d cycle %0d", read.first_byte(),
                       read.request_bytes(), read.tag, read.cycle);
        end
      end
    endfunction

    // =========================================================================
    // Events
    // =========================================================================

    task random_vf_flr(hep_rand_slot slot);
      random_note($sformatf("FLR of VF %0d", slot.func));
      env.vf_flr(slot.func);
      random_vf_flr_finish(slot);
    endtask

    task random_vf_flr_finish(hep_rand_slot slot);
      longint unsigned ready_cycle;
      bit ready;
      int f = slot.func;
      random_send_during_reset(slot);
      env.wait_vf_ready(f, RANDOM_READY_BOUND, ready_cycle, ready);
      hep_check::ok(ready, $sformatf("VF %0d does not answer after its FLR", f));
      env.monitor.silent_from.delete(f);
      foreach (slot.rx_pairs[r]) expect_ring_reset(slot.rx_pairs[r], 0, $sformatf("VF %0d after FLR", f));
      expect_ring_reset(slot.tx_pair, 1, $sformatf("VF %0d after FLR", f));
      rand_resets++;
      random_slot_restart(slot);
    endtask

    // Frames for the VF between its FLR and the restart, which sets Bus Master
    // Enable again, are dropped under VF disabled. The restart waits until
    // each has been classified.
    task random_send_during_reset(hep_rand_slot slot, int most = 3);
      hep_frame sent[$];
      int count = $urandom_range(most, 1);
      for (int i = 0; i < count; i++) begin
        hep_rand_frame draw = new();
        draw.vlan = slot.vlan_ids[$urandom_range(slot.vlan_ids.size() - 1)];
        draw.keyed = 0;
        draw.sound_only = 1;
        void'(draw.randomize());
        coverage.sample_shape(draw);
        void'(env.send_frame(slot.setup.port, draw.frame));
        sent.push_back(draw.frame);
      end
      foreach (sent[i]) while (sent[i].sof_cycle == 0) env.wait_cycles(8);
      env.wait_cycles(sent[$].length() / 16 + RANDOM_VERDICT_CYCLES);
    endtask

    // FLR of one VF while the others carry traffic. The VF's own traffic is
    // stopped and finished first, so that every outcome stays decided.
    task random_vf_flr_busy(hep_rand_slot slot);
      random_vf_flr_settle(slot);
      coverage.sample_reset(EVENT_VF_FLR, TRAFFIC_BUSY);
      random_vf_flr(slot);
      slot.excluded = 0;
    endtask

    task random_vf_flr_settle(hep_rand_slot slot);
      int f = slot.func;
      env.wait_cycles($urandom_range(3000, 500));
      slot.excluded = 1;
      for (int p = 0; p < NUM_PORTS; p++)
        while (env.mac_rx[p].queue.size() > 0 || env.mac_rx[p].current != null) env.wait_cycles(1);
      begin
        longint unsigned start = env.vif.cycle;
        while (!random_settled(slot) && env.vif.cycle < start + RANDOM_QUIET_BOUND) env.wait_cycles(16);
        hep_check::ok(random_settled(slot), $sformatf("VF %0d traffic not finished before its FLR", f));
      end
      // Messages follow their writebacks
      env.wait_cycles(600);
      foreach (slot.rx_pairs[r]) begin
        env.board.check_ring(slot.rx_pairs[r], 0);
        env.model.rx_ring[slot.rx_pairs[r]].used.delete();
      end
      env.board.check_ring(slot.tx_pair, 1);
      env.model.tx_ring[slot.tx_pair].used.delete();
    endtask

    // Every ring of the slot written back and every frame of it sent
    function bit random_settled(hep_rand_slot slot);
      foreach (slot.rx_pairs[r])
        if (!env.board.ring_complete(slot.rx_pairs[r], env.model.rx_ring[slot.rx_pairs[r]])) return 0;
      if (!env.board.ring_complete(slot.tx_pair, env.model.tx_ring[slot.tx_pair])) return 0;
      foreach (env.model.outcomes[i]) begin
        hep_outcome outcome = env.model.outcomes[i];
        int port;
        bit found = 0;
        if (outcome.func != slot.func || !(outcome.kind inside {OUT_FORWARD, OUT_TX_SENT})) continue;
        port = (outcome.kind == OUT_FORWARD) ? 1 - outcome.port : outcome.port;
        foreach (env.mac_tx[port].received[r])
          if (outcome.frame.same_bytes(env.mac_tx[port].received[r].bytes)) begin
            found = 1;
            break;
          end
        if (!found) return 0;
      end
      return 1;
    endfunction

    task random_numvfs_write(traffic_state_e traffic);
      int value = (rand_config.num_vfs == NUM_VF) ? 1 : rand_config.num_vfs + 1;
      env.wait_cycles($urandom_range(2000, 10));
      random_note($sformatf("NumVFs write of %0d while VF Enable is set", value));
      env.cfg_write(0, 12'h160, value, 4'b0011);
      env.cfg_expect(0, 12'h160, rand_config.num_vfs, 32'h0000_FFFF, "NumVFs after a write while VF Enable is set");
      coverage.sample_reset(EVENT_NUMVFS_WRITE, traffic);
    endtask

    // With traffic busy, the host holds every read of the VFs, TX descriptors
    // are posted, and VF Enable is cleared while the reads are outstanding.
    // The holds end well within a read timeout, so no completion is
    // unexpected. Frames for the VFs then arrive while VF Enable is clear.
    task random_vf_enable_cycle(traffic_state_e traffic);
      bit [31:0] data;
      bit [2:0] status;
      bit [63:0] value;
      bit [63:0] status_before;
      bit [63:0] status_after;
      int f = rand_slots[0].func;
      bit busy = traffic == TRAFFIC_BUSY;

      if (busy) begin
        longint unsigned start;
        env.mmio_read(0, 20'h90008, status_before);
        foreach (rand_slots[s]) env.responder.hold_function[rand_slots[s].func] = 1;
        foreach (rand_slots[s]) random_post(rand_slots[s], $urandom_range(8, 3));
        start = env.vif.cycle;
        while (random_vf_reads() == 0 && env.vif.cycle < start + RANDOM_HELD_BOUND) env.wait_cycles(4);
        hep_check::ok(random_vf_reads() > 0, "no read of a VF outstanding before VF Enable is cleared");
        env.wait_cycles($urandom_range(100));
        random_note($sformatf("VF Enable cleared with %0d reads of the VFs held", random_vf_reads()));
      end else begin
        random_note("VF Enable cleared and set");
      end

      env.cfg_write(0, 12'h158, 32'h0000_0018, 4'b0001);
      if (busy) begin
        foreach (rand_slots[s]) begin
          hep_rand_slot slot = rand_slots[s];
          env.monitor.silent_from[slot.func] = env.vif.cycle + QUIESCE_BOUND;
          foreach (env.model.tx_ring[slot.tx_pair].used[index])
            if (env.model.tx_ring[slot.tx_pair].used[index].fault != null)
              env.model.withdraw_fault(env.model.tx_ring[slot.tx_pair].used[index].fault);
          foreach (slot.rx_pairs[r]) env.model.abort_used(env.model.rx_ring[slot.rx_pairs[r]], slot.func);
          env.model.abort_used(env.model.tx_ring[slot.tx_pair], slot.func);
        end
        env.mmio_read_raw(env.bar_address(f, 20'h0), 8, value, status);
        hep_check::equal(status, 3'b001, $sformatf("VF %0d BAR read with VF Enable clear", f));
      end
      env.cfg_request(0, f, 12'h000, 0, 4'hF, data, status);
      hep_check::equal(status, 3'b001, $sformatf("configuration read of VF %0d with VF Enable clear", f));
      if (busy) begin
        env.wait_cycles($urandom_range(1000, 200));
        foreach (rand_slots[s]) env.responder.hold_function.delete(rand_slots[s].func);
        fork
          begin
            foreach (rand_slots[s])
              fork
                automatic hep_rand_slot slot = rand_slots[s];
                random_send_during_reset(slot, 1);
              join_none
            wait fork;
          end
        join
      end

      env.cfg_write(0, 12'h158, 32'h0000_0019, 4'b0001);
      env.cfg_request(0, f, 12'h000, 0, 4'hF, data, status);
      hep_check::equal(status, 3'b000, $sformatf("first configuration read of VF %0d after VF Enable", f));
      hep_check::equal(data, 32'hFFFF_FFFF, $sformatf("VF %0d vendor and device ID", f));
      coverage.sample_reset(EVENT_VF_ENABLE_CYCLE, traffic);
      rand_resets++;
      // The reset of every VF may still run after VF Enable is set again
      foreach (rand_slots[s]) begin
        hep_rand_slot slot = rand_slots[s];
        longint unsigned ready_cycle;
        bit ready;
        env.wait_vf_ready(slot.func, RANDOM_READY_BOUND, ready_cycle, ready);
        hep_check::ok(ready, $sformatf("VF %0d does not answer after VF Enable is set", slot.func));
        env.monitor.silent_from.delete(slot.func);
        begin
          string what = $sformatf("VF %0d after VF Enable was cleared", slot.func);
          foreach (slot.rx_pairs[r]) expect_ring_reset(slot.rx_pairs[r], 0, what);
          expect_ring_reset(slot.tx_pair, 1, what);
          env.cfg_expect(slot.func, 12'h004, 0, 32'h0000_0006, {what, ": command"});
          env.cfg_expect(slot.func, 12'h080, 0, 32'hC000_0000, {what, ": MSI-X control"});
          expect_msix_reset(slot.func, 1, what);
          expect_register(0, 20'h08040 + 20'(128 * slot.func), 0, 64'h3, {what, ": MBX_CTRL"});
        end
      end
      foreach (rand_slots[s]) random_slot_restart(rand_slots[s]);
      if (busy) begin
        env.mmio_read(0, 20'h90008, status_after);
        hep_check::equal(status_after[47:32], status_before[47:32],
                         "unexpected completions across VF Enable cleared and set");
      end
    endtask

    // Reads of the set-up VFs that the host has not completed
    function int random_vf_reads();
      int count = 0;
      foreach (rand_slots[s]) count += env.responder.pending_for(rand_slots[s].func);
      return count;
    endfunction

    // rst_n, hot reset or PF FLR. With traffic busy, DMA is in flight and the
    // MAC receivers are idle at the reset, and only what left before it is
    // compared: each frame out of a port must be one the model sends there.
    task random_global_reset(event_kind_e kind, bit busy);
      if (busy) begin
        for (int p = 0; p < NUM_PORTS; p++)
          while (env.mac_rx[p].queue.size() > 0 || env.mac_rx[p].current != null) env.wait_cycles(1);
        env.wait_cycles($urandom_range(200, 1));
      end
      random_note($sformatf("%s with traffic %s", kind.name(), busy ? "busy" : "idle"));
      coverage.sample_reset(kind, busy ? TRAFFIC_BUSY : TRAFFIC_IDLE);
      case (kind)
        EVENT_RST_N:     random_rst_n();
        EVENT_HOT_RESET: random_hot_reset();
        default:         random_pf_flr();
      endcase
      if (busy) env.board.check_ports_sent();
      rand_resets++;
      env.host.clear_injections();
      random_retire();
      env.mac_tx[0].received.delete();
      env.mac_tx[1].received.delete();
      if (kind == EVENT_RST_N) env.model.flow_occupancy_clear();
      random_bring_up(0);
    endtask

    // A configuration read waits through the reset and is taken in the first
    // normal cycle, and a frame starts in the cycle after it
    task random_rst_n();
      hep_tlp request;
      hep_tlp completion;
      hep_frame early;
      longint unsigned release_cycle;
      int tag;
      int port = $urandom_range(1);
      @(negedge env.vif.clk);
      env.vif.rst_n = 0;
      env.rc.on_reset();
      env.credits.on_reset();
      env.monitor.on_reset();
      env.responder.on_reset();
      env.model.reset_all();
      env.monitor.bus = 0;
      // The request is queued only from the third cycle of the reset. Queued at
      // the falling edge that lowers rst_n, the driver could see the ready of
      // the cycle before and take the beat as accepted, depending on the order
      // in which the simulator runs the two at that edge.
      env.wait_cycles(3);
      tag = env.rc.allocate_tag();
      request = hep_tlp::config_request(0, 0, {env.bus, 8'h00}, 12'h000, 0, 4'hF,
                                        env.rc.requester_id, 8'(tag));
      env.rc.send(request);
      env.wait_cycles($urandom_range(37, 1));
      env.vif.rst_n = 1;
      env.vif.pcie_link_up = 1;
      release_cycle = env.vif.cycle;
      early = hep_frame::udp4(60 + $urandom_range(200), 12'($urandom_range(4095)), $urandom,
                              $urandom, 1, 2);
      early.not_before = release_cycle + 3;
      env.mac_rx[port].pace = MAC_PACE_BACK_TO_BACK;
      void'(env.send_frame(port, early));
      env.rc.wait_completion(tag, env.completion_timeout, completion);
      hep_check::equal(env.rc.last_accept_cycle - release_cycle, 2,
                       "cycle of the first request accepted after rst_n");
      if (hep_check::ok(completion != null && completion.data.size() == 4,
                        "no completion of the first request after rst_n"))
        hep_check::equal({completion.data[3], completion.data[2], completion.data[1],
                          completion.data[0]}, 32'h0100_ABCD, "PF IDs after rst_n");
      while (env.vif.cycle < release_cycle + 4) env.wait_cycles(1);
      hep_check::equal(early.sof_cycle, release_cycle + 3, "frame start in the first normal cycle");
      env.mac_rx[port].pace = MAC_PACE_LINE_RATE;
      env.wait_mac_idle(400);
      env.enumerate(rand_config.num_vfs);
      env.enable_function(0);
    endtask

    task random_hot_reset();
      hep_tlp request;
      hep_tlp completion;
      longint unsigned pulse_cycle;
      int tag;
      env.responder.hold_all = 1;
      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      @(negedge env.vif.clk);
      env.vif.pcie_hot_reset = 1;
      pulse_cycle = env.vif.cycle;
      tag = env.rc.allocate_tag();
      request = hep_tlp::config_request(0, 0, {env.bus, 8'h00}, 12'h000, 0, 4'hF,
                                        env.rc.requester_id, 8'(tag));
      #1;
      env.rc.send(request);
      @(negedge env.vif.clk);
      env.vif.pcie_hot_reset = 0;
      #1;
      hep_check::equal(env.rc.last_accept_cycle, pulse_cycle + 1,
                       "cycle of the request presented after the hot reset pulse");
      env.responder.hold_all = 0;
      env.model.reset_window_all(pulse_cycle - 3, 0);
      env.cfg_complete(request, RANDOM_READY_BOUND, completion);
      random_note($sformatf("hot reset: first CfgRd0 served by its copy arriving %0d cycles after the pulse",
                            env.cfg_arrival - longint'(pulse_cycle)));
      if (hep_check::ok(completion != null && completion.status == 0 && completion.data.size() == 4,
                        "no completion of the first request after the hot reset"))
        hep_check::equal({completion.data[3], completion.data[2], completion.data[1],
                          completion.data[0]}, 32'h0100_ABCD, "PF IDs after the hot reset");
      // The bus number is cleared with the configuration space, after the
      // PF FLR part of the hot reset, so reads may carry the old one until then
      env.model.reset_all();
      random_config_cleared("hot reset");
      env.monitor.bus = 0;
      env.enumerate(rand_config.num_vfs);
      env.enable_function(0);
    endtask

    // The interface gives no time after which a PF FLR or hot reset is over, so
    // the PF's BAR is polled until its address reads 0, and a read timeout plus
    // the specified bound of the last step are waited out before enumeration
    task random_config_cleared(string what);
      bit [31:0] data = '1;
      longint unsigned start = env.vif.cycle;
      // Completions before the next CfgWr0 may carry bus 0, so only status is
      // read. A CRS is not repeated here and counts as not yet cleared.
      while (data[31:4] != 0 && env.vif.cycle < start + RANDOM_READY_BOUND) begin
        hep_tlp completion;
        hep_tlp request = hep_tlp::config_request(0, 0, {env.bus, 8'h00}, 12'h010, 0, 4'hF,
                                                  env.rc.requester_id, 8'(env.rc.allocate_tag()));
        env.rc.send(request);
        env.cfg_complete(request, env.completion_timeout, completion, 0);
        data = '1;
        if (completion != null && completion.status == 0 && completion.data.size() == 4)
          data = {completion.data[3], completion.data[2], completion.data[1], completion.data[0]};
      end
      hep_check::equal(data[31:4], 0, {"PF BAR0 address after ", what});
      random_note($sformatf("%s: BAR0 cleared after %0d cycles", what, env.vif.cycle - start));
      env.wait_cycles(rand_config.completion_timeout + FLR_BOUND);
    endtask

    task random_pf_flr();
      int mps = env.monitor.mps_bytes;
      int mrrs = env.monitor.mrrs_bytes;
      env.cfg_write(0, 12'h048, 32'h0000_8000, 4'b0010);
      // Requests issued before the quiesce point still use the old sizes
      env.monitor.mps_bytes = mps;
      env.monitor.mrrs_bytes = mrrs;
      random_config_cleared("PF FLR");
      env.enumerate(rand_config.num_vfs);
      env.enable_function(0);
      expect_register(0, 20'h00000, 64'h4845_5001, 64'hFFFF_FFFF, "HEP_ID after PF FLR");
    endtask

    // =========================================================================
    // Descriptor read failure
    // =========================================================================

    hep_rand_slot  rand_failed_slot;
    int            rand_failed_pair;
    bit            rand_failed_tx;
    bit [63:0]     rand_failed_phys;
    int            rand_failed_writes;

    // The read of the first descriptor that random_post writes is answered with
    // UR or CA. Only a TX ring or an empty RX ring is chosen, because either
    // reads that descriptor at once, so the ring stops before a frame can use it.
    function void random_arm_descriptor_failure(hep_rand_slot avoid);
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      int r = $urandom_range(slot.rx_pairs.size());
      inject_kind_e kind = $urandom_range(1) ? INJECT_UR : INJECT_CA;
      hep_ring_model ring;
      bit [63:0] phys;
      rand_failed_slot = null;
      if (slot == avoid || slot.excluded || !slot.up) return;

      rand_failed_tx = (r == slot.rx_pairs.size()) ||
                       env.model.rx_ring[slot.rx_pairs[r]].next != env.model.rx_ring[slot.rx_pairs[r]].tail;
      rand_failed_pair = rand_failed_tx ? slot.tx_pair : slot.rx_pairs[r];
      ring = rand_failed_tx ? env.model.tx_ring[rand_failed_pair] : env.model.rx_ring[rand_failed_pair];
      phys = env.board.ring_slot_phys(slot.func, ring, ring.tail);
      if (phys == 0) return;

      env.host.inject(phys, 16, kind, 1);
      env.model.stop_ring(ring);
      rand_failed_slot = slot;
      rand_failed_phys = phys;
      rand_failed_writes = env.host.writes.size();
      random_note($sformatf("%s read of %s pair %0d descriptor %0d of VF %0d", kind.name(),
                            rand_failed_tx ? "TX" : "RX", rand_failed_pair, ring.tail, slot.func));
    endfunction

    // The error bit sets and the ring's vector fires when its interrupt is enabled
    task random_expect_ring_stop();
      hep_rand_slot slot = rand_failed_slot;
      int q = rand_failed_pair;
      hep_ring_model ring;
      bit [19:0] control;
      bit [63:0] value = 0;
      longint unsigned start = env.vif.cycle;
      int f;
      if (slot == null) return;
      f = slot.func;
      ring = rand_failed_tx ? env.model.tx_ring[q] : env.model.rx_ring[q];
      control = 20'h20000 + 20'(64 * q) + (rand_failed_tx ? 20'h28 : 20'h08);

      while (!value[31] && env.vif.cycle < start + RANDOM_READY_BOUND) begin
        env.wait_cycles(64);
        env.mmio_read(0, control, value);
      end
      hep_check::ok(value[31], $sformatf("%s pair %0d: error bit not set after a failed descriptor read",
                                         rand_failed_tx ? "TX" : "RX", q));
      random_note($sformatf("pair %0d stopped after %0d cycles", q, env.vif.cycle - start));

      if (ring.irq_enable && env.model.msix_enable[f] && !env.model.msix_function_mask[f] &&
          !env.model.msix_masked[f][ring.vector]) begin
        bit seen = 0;
        start = env.vif.cycle;
        while (!seen && env.vif.cycle < start + RANDOM_MESSAGE_BOUND) begin
          for (int i = rand_failed_writes; i < env.host.writes.size(); i++)
            if (env.host.writes[i].address == env.model.msix_address[f][ring.vector]) seen = 1;
          if (!seen) env.wait_cycles(16);
        end
        hep_check::ok(seen, $sformatf("no MSI-X message of VF %0d vector %0d after pair %0d stopped",
                                      f, ring.vector, q));
      end
    endtask

    // At a quiet point the stopped ring is disabled, and enabled again once busy clears
    task random_restart_failed_ring();
      hep_rand_slot slot = rand_failed_slot;
      int q = rand_failed_pair;
      bit tx = rand_failed_tx;
      bit [19:0] block = 20'h20000 + 20'(64 * q) + (tx ? 20'h20 : 20'h0);
      hep_ring_model ring;
      bit [63:0] value = '1;
      longint unsigned start = env.vif.cycle;
      int size_log;
      bit irq;
      if (slot == null) return;
      rand_failed_slot = null;
      env.host.withdraw(rand_failed_phys);
      ring = tx ? env.model.tx_ring[q] : env.model.rx_ring[q];
      if (!ring.stopped) return;
      size_log = tx ? slot.setup.tx_size_log : slot.setup.rx_size_log;
      irq = slot.setup.irq_enable;

      env.mmio_write(0, block + 8, (irq << 24) | (1 << 16) | size_log);
      while (value[30] && env.vif.cycle < start + RANDOM_READY_BOUND) env.mmio_read(0, block + 8, value);
      hep_check::ok(!value[30], $sformatf("pair %0d busy after its enable is cleared", q));
      env.ring_setup(q, tx, ring.base, size_log, 1, irq);
      expect_register(0, block + 8, 0, 64'h8000_0000,
                      $sformatf("error bit of pair %0d after enable is set again", q));
      expect_register(0, block + 20'h10, 0, 64'hFFF,
                      $sformatf("HEAD of pair %0d after enable is set again", q));
    endtask

    // =========================================================================
    // RX overflow: a burst into one VF with posted writes held back
    // =========================================================================

    // With posted credits starved no delivered frame can leave the packet
    // buffer, and frames of at least two blocks are sent to one VF until they
    // would fill it twice over. The VF's frames wait behind the first ones in
    // arrival order, whatever their descriptors. In two bursts of three a
    // small PB_CAP makes the VF's share run out before its ring does, and in
    // the third the port's own blocks have to run out. The checkpoint then
    // settles which frames found no space.
    localparam int RANDOM_BURST_BLOCKS   = 512;
    localparam int RANDOM_MESSAGE_BOUND  = 4000;

    task random_overflow_burst();
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      int port = slot.setup.port;
      hep_outcome group[$];
      int blocks = 0;
      int overflowed;
      int share = ($urandom_range(2) == 0) ? 256 : $urandom_range(64, 8);
      int longest = (slot.setup.buffer_bytes < MAX_FRAME_BYTES) ? slot.setup.buffer_bytes : MAX_FRAME_BYTES;
      bit [19:0] cap = (port == 0) ? 20'hA0000 : 20'hA8000;
      if (slot.excluded || !slot.up || slot == rand_failed_slot) return;

      // Called after a checkpoint, because random_post writes over the
      // descriptors that the epoch has used. Frames without a flow entry or
      // ACL rule go to the first ring.
      random_post(slot, 0);
      env.default_action(slot.func, ACT_DELIVER, 0);
      env.mmio_write(0, cap + 20'(8 * slot.func), share);
      env.flush_writes();
      random_note($sformatf("burst of %0d blocks into VF %0d on port %0d, PB_CAP %0d, posted credits starved",
                            RANDOM_BURST_BLOCKS, slot.func, port, share));

      env.credits.starve(CREDIT_PH, 1);
      env.credits.starve(CREDIT_PH + 1, 1);
      while (blocks < RANDOM_BURST_BLOCKS) begin
        hep_rand_frame draw = new();
        draw.vlan = slot.vlan_ids[$urandom_range(slot.vlan_ids.size() - 1)];
        draw.keyed = 0;
        draw.fixed_length = $urandom_range(longest, 257);
        if (!draw.randomize()) begin
          hep_check::fail("frame does not randomize");
          break;
        end
        coverage.sample_shape(draw);
        while (env.mac_rx[port].queue.size() >= 2) env.wait_cycles(1);
        group.push_back(env.send_frame(port, draw.frame));
        blocks += (draw.frame.length() + 255) / 256;
      end
      env.wait_mac_idle(200);
      env.credits.starve(CREDIT_PH, 0);
      env.credits.starve(CREDIT_PH + 1, 0);

      begin
        int reasons[int];
        foreach (group[g]) reasons[int'(group[g].counter)]++;
        random_note($sformatf("burst sent, model outcomes by counter %p", reasons));
      end
      random_checkpoint();
      overflowed = 0;
      foreach (group[g]) if (group[g].counter == CNT_DROP_OVERFLOW) overflowed++;
      env.default_action(slot.func, slot.setup.default_kind, slot.setup.default_queue);
      env.mmio_write(0, cap + 20'(8 * slot.func), 256);
      random_note($sformatf("burst: %0d of %0d frames found no space", overflowed, group.size()));
    endtask

    // =========================================================================
    // VF FLR with the VF's own reads in flight
    // =========================================================================

    // The VF's frames are finished first, then its reads are held by the host,
    // TX descriptors are posted and the FLR is issued while the reads are
    // outstanding. The holds end long before a read could time out, so every
    // completion comes while the reset waits for it and none is unexpected.
    task random_vf_flr_reads(hep_rand_slot slot);
      int f = slot.func;
      longint unsigned start;
      bit [63:0] status_before;
      bit [63:0] status_after;
      bit [63:0] value;
      bit [2:0] status;
      random_vf_flr_settle(slot);

      env.mmio_read(0, 20'h90008, status_before);
      env.responder.hold_function[f] = 1;
      random_post(slot, $urandom_range(8, 3));
      start = env.vif.cycle;
      while (env.responder.pending_for(f) == 0 && env.vif.cycle < start + RANDOM_HELD_BOUND)
        env.wait_cycles(4);
      hep_check::ok(env.responder.pending_for(f) > 0,
                    $sformatf("no read of VF %0d outstanding before its FLR", f));
      env.wait_cycles($urandom_range(100));
      random_note($sformatf("FLR of VF %0d with %0d of its reads held", f, env.responder.pending_for(f)));

      // No descriptor of the VF was read, so none of them makes a fault record
      env.vf_flr(f);
      env.monitor.silent_from[f] = env.vif.cycle + QUIESCE_BOUND;
      foreach (env.model.tx_ring[slot.tx_pair].used[index])
        if (env.model.tx_ring[slot.tx_pair].used[index].fault != null)
          env.model.withdraw_fault(env.model.tx_ring[slot.tx_pair].used[index].fault);
      foreach (slot.rx_pairs[r]) env.model.abort_used(env.model.rx_ring[slot.rx_pairs[r]], f);
      env.model.abort_used(env.model.tx_ring[slot.tx_pair], f);
      env.mmio_read_raw(env.bar_address(f, 20'h0), 8, value, status);
      hep_check::equal(status, 3'b001, $sformatf("VF %0d BAR read while its reads are outstanding", f));
      env.wait_cycles($urandom_range(1000, 200));
      env.responder.hold_function.delete(f);

      coverage.sample_reset(EVENT_VF_FLR, TRAFFIC_BUSY);
      random_vf_flr_finish(slot);
      env.mmio_read(0, 20'h90008, status_after);
      hep_check::equal(status_after[47:32], status_before[47:32],
                       $sformatf("unexpected completions across the FLR of VF %0d", f));
      slot.excluded = 0;
    endtask

    // =========================================================================
    // Table-full flow insert
    // =========================================================================

    // Keys whose two buckets are the same pair. The CRC is affine in the key,
    // so key bits whose bucket changes cancel out give keys with equal buckets.
    // The bits changed are the destination address bits 31:0 and both ports.
    function void random_colliding_keys(flow_key_t base, int count, ref flow_key_t keys[$]);
      bit [FLOW_KEY_W-1:0] vector = base;
      bit [21:0] reference = random_bucket_pair(base);
      bit [21:0] pivot[22];
      bit [63:0] pivot_mask[22];
      bit        pivot_valid[22];
      keys.delete();
      keys.push_back(base);
      foreach (pivot_valid[b]) pivot_valid[b] = 0;
      for (int j = 0; j < 64 && keys.size() < count; j++) begin
        bit [FLOW_KEY_W-1:0] flipped = vector;
        bit [21:0] column;
        bit [63:0] mask = 64'b1 << j;
        flipped[random_free_bit(j)] ^= 1'b1;
        column = random_bucket_pair(flow_key_t'(flipped)) ^ reference;
        for (int b = 21; b >= 0 && column != 0; b--) begin
          if (!column[b]) continue;
          if (pivot_valid[b]) begin
            column ^= pivot[b];
            mask ^= pivot_mask[b];
          end else begin
            pivot[b] = column;
            pivot_mask[b] = mask;
            pivot_valid[b] = 1;
            column = 0;
            mask = 0;
          end
        end
        if (mask != 0) begin
          bit [FLOW_KEY_W-1:0] key = vector;
          for (int i = 0; i < 64; i++) if (mask[i]) key[random_free_bit(i)] ^= 1'b1;
          keys.push_back(flow_key_t'(key));
        end
      end
    endfunction

    function int random_free_bit(int j);
      return (j < 32) ? j : 256 + (j - 32);
    endfunction

    function bit [21:0] random_bucket_pair(flow_key_t key);
      int bucket[2];
      hep_ref_model::flow_buckets(key, bucket);
      return {11'(bucket[1]), 11'(bucket[0])};
    endfunction

    // Twelve inserts of keys that share both buckets: no more than the eight
    // ways of the two buckets can hold them, so at least four are table full
    task random_flow_full();
      hep_rand_slot slot = rand_slots[$urandom_range(rand_slots.size() - 1)];
      flow_key_t base = random_key(slot.func);
      flow_key_t keys[$];
      int full_before = rand_full_results;
      int accepted = 0;
      if (slot.excluded || !slot.up) return;
      base.ip_v6 = 1;
      base.protocol = 8'd17;
      base.src_addr = {$urandom, $urandom, $urandom, $urandom};
      base.dst_addr = {64'h2001_0DB8_0000_0000, $urandom, $urandom};
      random_colliding_keys(base, 12, keys);
      if (!hep_check::equal(keys.size(), 12, "keys found with one bucket pair")) return;
      foreach (keys[k])
        hep_check::equal(random_bucket_pair(keys[k]), random_bucket_pair(base),
                         $sformatf("bucket pair of colliding key %0d", k));

      for (int group_start = 0; group_start < keys.size(); group_start += FLOW_RESULT_DEPTH) begin
        int issued = 0;
        for (int k = group_start; k < keys.size() && k < group_start + FLOW_RESULT_DEPTH; k++) begin
          random_flow_command(0, keys[k], ACT_DROP, 0, FLOW_OP_INSERT, $sformatf("%h", keys[k]));
          issued++;
        end
        env.wait_cycles(64);
        random_flow_results(0, issued);
      end

      foreach (keys[k]) if (env.model.flow_action.exists($sformatf("%h", keys[k]))) accepted++;
      random_note($sformatf("%0d keys of one bucket pair of VF %0d: %0d inserted, %0d table full",
                            keys.size(), slot.func, accepted, rand_full_results - full_before));
      hep_check::ok(accepted <= 2 * FLOW_WAYS,
                    $sformatf("%0d keys of one bucket pair in the flow table", accepted));
      hep_check::equal(rand_full_results - full_before, keys.size() - accepted,
                       "table-full results of keys of one bucket pair");
    endtask
