// =============================================================================
// hep_top_tests_probe.sv : probes of ring, queue, cap and interrupt rules
// =============================================================================

    // Test bounds, not design limits
    localparam int PROBE_FETCH_WAIT   = 3000;
    localparam int PROBE_BUSY_POLLS   = 200;
    localparam int PROBE_PARK_FRAMES  = 24;
    localparam int PROBE_HOLD_AFTER   = 1500;
    localparam int PROBE_RELEASE_WAIT = 500;
    localparam int PROBE_WB_SLACK     = 300;
    localparam int PROBE_WB_TIMER     = 3000;
    localparam int PROBE_IDLE_TIMER   = 2000;
    localparam int PROBE_FRAME_GAP    = 200;

    // Specified limits
    localparam int LATE_READ_CYCLES   = 2017;
    localparam int HELD_LOW_READS     = 2;
    localparam int RING_CAP_CHUNKS    = 48;
    localparam int EGRESS_SLACK       = 64;
    localparam int SWEEP_CYCLES       = 264;
    localparam int QM_WB_TIMER_RESET  = 256;

    task run_probe(string name, output bit known);
      known = 1;
      case (name)
        "ring_rules":       ring_rules();
        "vf_flr_tx_parked": vf_flr_tx_parked();
        "desc_read_limit":  desc_read_limit();
        "rx_caps":          rx_caps();
        "forward_order":    forward_order();
        "fault_queue_full": fault_queue_full();
        "writeback_timer":  writeback_timer();
        "irq_mod_change":   irq_mod_change();
        "idle_return":      idle_return();
        "length_limits":    length_limits();
        "pb_cap_boundary":  pb_cap_boundary();
        "vf_flr_tx_parked_both": vf_flr_tx_parked_both();
        "vf_flr_tx_midframe": vf_flr_tx_midframe();
        "msix_function_mask": msix_function_mask();
        "late_completion":  late_completion();
        "desc_read_error":  desc_read_error();
        "memory_enable":    memory_enable();
        "flr_walk_held":    flr_walk_held();
        "reset_start_edge": reset_start_edge();
        "flow_lookup_moves": flow_lookup_moves();
        "acl_commit_torn":  acl_commit_torn();
        default:            known = 0;
      endcase
    endtask

    // =========================================================================
    // ring_rules
    // =========================================================================

    function bit [19:0] pair_block(int q);
      return 20'h20000 + 20'(64 * q);
    endfunction

    task send_vlan_frames(int vlan, int count, int length);
      for (int i = 0; i < count; i++)
        void'(env.send_frame(0, hep_frame::udp4(length + 4 * i, 12'(vlan), 32'h0A00_0001 + i,
                                                32'h0A00_0002, 16'(3000 + i), 16'd2000)));
      env.wait_mac_idle(200);
    endtask

    // QMAP, base and TAIL writes are taken only in the ring states that the
    // specification allows, and a VF reaches only the pairs mapped to it
    task ring_rules();
      bit [63:0] moved_base;
      bit [63:0] value;
      int polls;

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      env.instance_map(0, 200, 2);
      env.default_action(2, ACT_DELIVER, 0);
      rx_ring_up(1, 5, 0, 4, 4, ring_iova, buffer_iova, 2048);
      rx_ring_up(2, 6, 0, 4, 4, ring_iova, buffer_iova, 2048);
      env.wait_cycles(PROBE_FETCH_WAIT);

      // QMAP write while the pair's RX ring is enabled
      env.mmio_write(0, 20'h24000 + 20'(8 * 5), 64'h1_0102);
      expect_register(0, 20'h24000 + 20'(8 * 5), 64'h1_0001, 64'h1_07FF,
                      "QMAP of an enabled pair after a write");
      expect_register(2, 20'h0448, 0, '1, "RX_CTRL of VF 2 local queue 1, not assigned");
      expect_register(1, 20'h0408, 64'h0101_0104, 64'h011F_010F, "RX_CTRL of VF 1 local queue 0");

      // Writes of VF 1 to a local queue it does not own
      env.mmio_write(1, 20'h04C8, 64'h0101_0103);
      env.mmio_write(1, 20'h04D8, 5);
      env.mmio_write(1, 20'h04C0, ring_iova + 64'h4000);
      expect_register(1, 20'h04C8, 0, '1, "RX_CTRL of VF 1 local queue 3, not assigned");
      expect_register(1, 20'h04D8, 0, '1, "RX_TAIL of VF 1 local queue 3, not assigned");
      for (int q = 0; q < 8; q++)
        if (q != 5 && q != 6)
          expect_register(0, pair_block(q) + 20'h08, 0, '1,
                          $sformatf("RX_CTRL of unused pair %0d after VF writes", q));

      // RX_BASE write while enabled, with descriptors at the new place that
      // must never be used
      moved_base = env.ring_memory(1, ring_iova + 64'h8000, 4);
      for (int i = 0; i < 16; i++)
        env.write_descriptor(1, moved_base, i, buffer_iova + 64'h10_0000, 2048);
      void'(env.tables[1].map_buffer(buffer_iova + 64'h10_0000, 4096));
      env.mmio_write(0, pair_block(5), moved_base);
      for (int i = 4; i < 8; i++) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 4096;
        void'(env.tables[1].map_buffer(buffer, 2048));
        env.write_descriptor(1, ring_iova, i, buffer, 2048);
      end
      env.ring_tail(5, 0, 8);
      env.wait_cycles(PROBE_FETCH_WAIT);
      send_vlan_frames(100, 8, 200);
      send_vlan_frames(200, 2, 300);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(5) + 20'h10, 8, 64'hFFF, "RX_HEAD of pair 5 after 8 frames");
      expect_register(0, pair_block(6) + 20'h10, 2, 64'hFFF, "RX_HEAD of pair 6 after 2 frames");

      // Disable pair 6 and wait for busy to clear
      env.mmio_write(0, pair_block(6) + 20'h08, 64'h0101_0004);
      polls = 0;
      do begin
        env.mmio_read(0, pair_block(6) + 20'h08, value);
        polls++;
      end while (value[30] && polls < PROBE_BUSY_POLLS);
      hep_check::ok(!value[30], "busy of disabled pair 6 never clears");
      hep_check::equal(value[8], 0, "enable of pair 6 after it is cleared");

      // A TAIL write to a disabled ring is ignored, and a frame finds no descriptor
      env.ring_tail(6, 0, 7);
      expect_register(0, pair_block(6) + 20'h18, 4, 64'hFFF, "RX_TAIL of a disabled ring after a write");
      send_vlan_frames(200, 1, 400);

      // QMAP is taken once both rings are disabled
      env.mmio_write(0, 20'h24000 + 20'(8 * 6), 64'h1_0102);
      expect_register(0, 20'h24000 + 20'(8 * 6), 64'h1_0102, 64'h1_07FF, "QMAP of a disabled pair");
      expect_register(2, 20'h0408, 0, '1, "RX_CTRL of VF 2 local queue 0 after its pair moved");
      expect_register(2, 20'h0448, 64'h0101_0004, 64'h011F_010F,
                      "RX_CTRL of VF 2 local queue 1 after its pair moved");
      send_vlan_frames(200, 1, 500);

      // Enable through the VF's own view clears HEAD and TAIL
      env.mmio_write(2, 20'h0448, 64'h0101_0104);
      expect_register(0, pair_block(6) + 20'h10, 0, 64'hFFF, "RX_HEAD after enable");
      expect_register(0, pair_block(6) + 20'h18, 0, 64'hFFF, "RX_TAIL after enable");
      expect_register(0, pair_block(6) + 20'h08, 64'h0101_0104, 64'h811F_010F, "RX_CTRL after enable");
      for (int i = 0; i < 2; i++)
        env.write_descriptor(2, ring_iova, i, buffer_iova + 64'(i) * 4096, 2048);
      env.mmio_write(2, 20'h0458, 2);
      env.default_action(2, ACT_DELIVER, 1);
      env.wait_cycles(PROBE_FETCH_WAIT);
      send_vlan_frames(200, 2, 600);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(2, 20'h0450, 2, 64'hFFF, "RX_HEAD of VF 2 local queue 1");
      expect_register(0, pair_block(5) + 20'h00, ring_iova, 64'hFFFF_FFFF_FFFF_FF80,
                      "RX_BASE of pair 5 still in use");
    endtask

    // =========================================================================
    // vf_flr_tx_parked
    // =========================================================================

    // VF 2's first frame waits for a held read on port 0, so its later
    // frames fill the ring cap and the rest park. VF 1's frames sit whole in
    // the same port, whose MAC holds off. VF 2 is reset with its read still
    // held, and the read returns 1,500 cycles later.
    task vf_flr_tx_parked();
      string name = "vf_flr_tx_parked";
      hep_driven_ring kept;
      hep_driven_ring reset;
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned kept_first;
      longint unsigned reset_first;
      longint unsigned flr_at;
      longint unsigned step3_end;
      longint unsigned free_at;
      bit [63:0] held_iova;
      bit [63:0] held_phys;
      int admitted;
      int chunks_per_frame;

      for (int p = 0; p < NUM_PORTS; p++) begin
        env.mac_tx[p].ready_percent = 100;
        env.mac_tx[p].line_rate = 1;
        env.mac_tx[p].gap_bytes = 20;
      end
      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      driver = new(env);
      driver.tx_length_min = TXQ_LENGTH;
      driver.tx_length_max = TXQ_LENGTH;
      driver.refill = 0;
      load_ring(1, 0, 1, 4, TXQ_FRAMES, TXQ_LENGTH, 2048, 0, kept);
      load_ring(2, 0, 1, 5, PROBE_PARK_FRAMES, TXQ_LENGTH, 4096, 0, reset);

      // The first buffer of VF 2 is mapped ahead, so that its read can be held
      held_iova = pair_buffer_iova(reset.pair, 1);
      held_phys = env.tables[2].map_buffer(held_iova, 4096);
      env.wait_cycles(2000);

      env.mac_tx[0].ready_percent = 0;
      fork
        driver.run();
      join_none
      kept_first = driver.tx_sequence;
      driver.fill(kept);
      env.wait_cycles(TXQ_READ_WAIT / 2);
      env.responder.hold_range(held_phys, 4096);
      reset_first = driver.tx_sequence;
      driver.fill(reset);
      env.wait_cycles(TXQ_READ_WAIT);

      // Frames of VF 2 admitted: the held one and those the ring cap allows
      chunks_per_frame = (TXQ_LENGTH + 255) / 256;
      admitted = 0;
      for (int k = 0; k < PROBE_PARK_FRAMES; k++) begin
        bit [63:0] phys;
        if (!env.model.translate_quiet(2, held_iova + 64'(k) * 4096, ACCESS_READ, phys)) continue;
        foreach (env.monitor.read_log[i])
          if (env.monitor.read_log[i].requester_id[7:0] == 2 &&
              env.monitor.read_log[i].first_byte() == phys) begin
            admitted++;
            break;
          end
      end
      $display("%s: %0d frames of VF 2 issued their reads before the FLR, held reads %0d",
               name, admitted, env.responder.held_count());
      hep_check::ok(env.responder.held_count() > 0, "the first frame's read of VF 2 is not held");
      hep_check::ok(admitted <= 1 + RING_CAP_CHUNKS / chunks_per_frame,
                    $sformatf("%0d frames of VF 2 admitted behind a frame that is not whole, the ring cap allows %0d",
                              admitted, 1 + RING_CAP_CHUNKS / chunks_per_frame));
      hep_check::ok(admitted >= 3, $sformatf("only %0d frames of VF 2 admitted, two behind the first are always allowed",
                                            admitted));

      // FLR of VF 2 with its first read held
      driver.collect(reset);
      reset.halted = 1;
      env.vf_flr(2);
      flr_at = env.vif.cycle;
      env.monitor.silent_from[2] = flr_at + QUIESCE_BOUND;
      env.model.abort_used(env.model.tx_ring[reset.pair], 2);
      free_at = flr_at + TXQ_BUSY_AFTER;
      fork
        begin
          while (env.vif.cycle < free_at) env.wait_cycles(1);
          env.mac_tx[0].ready_percent = 100;
        end
      join_none

      env.wait_cycles(PROBE_HOLD_AFTER);
      env.responder.release_holds();
      while (env.responder.pending_for(2) > 0 && env.vif.cycle < flr_at + 20000) env.wait_cycles(4);
      hep_check::equal(env.responder.pending_for(2), 0, "reads of VF 2 still pending after the hold");
      step3_end = env.rc.completion_done.exists(2) ? env.rc.completion_done[2] : flr_at;
      $display("%s: FLR at cycle %0d, VF 2's held read completed at cycle %0d", name, flr_at, step3_end);
      flr_wait(2, step3_end, name);
      hep_check::ok(env.vif.cycle < free_at, "VF 2's reset waited for port 0");
      while (env.vif.cycle < free_at) env.wait_cycles(16);

      // VF 1 sends once the port is free, VF 2 is back at its reset state
      load_drain(200000);
      load_checks(3, drops);
      void'(txq_check_order(kept_first, reset_first, 1, flr_at));
      expect_ring_reset(reset.pair, 1, "TX ring of VF 2 after its FLR");
      expect_register(0, 20'h20000 + 20'(64 * kept.pair) + 20'h30, kept.tail, 64'hFFF,
                      "TX HEAD of VF 1");
      hep_check::equal(kept.written_back, TXQ_FRAMES, "writebacks of VF 1");
      hep_check::equal(kept.frames_ok, TXQ_FRAMES, "writebacks of VF 1 with status OK");
      $display("%s: drops by reason:%s", name, drop_text(drops));
    endtask

    // =========================================================================
    // desc_read_limit
    // =========================================================================

    // Descriptor reads pending at the host inside the ring pages of ring_phys,
    // from slot first on
    function int ring_reads_pending(const ref bit [63:0] ring_phys[$], input int first_slot);
      int count = 0;
      foreach (env.responder.pending[tag]) begin
        bit [63:0] start = env.responder.pending[tag].request.first_byte();
        foreach (ring_phys[r])
          if (start >= ring_phys[r] + 16 * first_slot && start < ring_phys[r] + 4096) count++;
      end
      return count;
    endfunction

    function int ring_reads_issued(const ref bit [63:0] ring_phys[$], input int first_slot);
      int count = 0;
      foreach (env.monitor.read_log[i]) begin
        bit [63:0] start = env.monitor.read_log[i].first_byte();
        foreach (ring_phys[r])
          if (start >= ring_phys[r] + 16 * first_slot && start < ring_phys[r] + 4096) count++;
      end
      return count;
    endfunction

    function string ring_reads_text(const ref bit [63:0] ring_phys[$]);
      string text = "";
      foreach (ring_phys[r]) begin
        int count = 0;
        longint unsigned last = 0;
        foreach (env.monitor.read_log[i]) begin
          bit [63:0] start = env.monitor.read_log[i].first_byte();
          if (start >= ring_phys[r] && start < ring_phys[r] + 4096) begin
            count++;
            last = env.monitor.read_log[i].cycle;
          end
        end
        text = {text, $sformatf(" ring %0d: %0d reads, last at %0d;", r, count, last)};
      end
      return text;
    endfunction

    // Posts count descriptors on each ring from slot first, buffers of 2 KB
    task limit_post(const ref int pairs[$], input int first, input int count);
      foreach (pairs[r]) begin
        for (int i = first; i < first + count; i++)
          env.write_descriptor(1, ring_iova + 64'(r) * 4096, i,
                               buffer_iova + 64'(r) * 64'h10_0000 + 64'(i) * 2048, 2048);
        env.ring_tail(pairs[r], 0, first + count);
      end
    endtask

    // Highest count of pending reads from slot first_slot on, over cycles
    task limit_watch(const ref bit [63:0] ring_phys[$], input int first_slot, input int cycles,
                     output int peak);
      peak = 0;
      repeat (cycles) begin
        int now = ring_reads_pending(ring_phys, first_slot);
        if (now > peak) peak = now;
        env.wait_cycles(1);
      end
    endtask

    // A VF is held low after its reset and after a late read, and released
    // by a read that returns in time
    task desc_read_limit();
      string name = "desc_read_limit";
      int pairs[$] = '{2, 3, 4, 5};
      bit [63:0] ring_phys[$];
      int peak;
      int issued;
      longint unsigned start;
      longint unsigned first_done;
      longint unsigned third_issued;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);

      // Rings that hand out nothing would return their borrowed chunks after
      // QM_IDLE_TIMER and stop fetching, so the timer is set to its highest value
      env.mmio_write(0, 20'h26008, 20'hF_FFFF);
      foreach (pairs[r]) begin
        bit [63:0] base = env.ring_memory(1, ring_iova + 64'(r) * 4096, 8);
        walk_result_t slot = hep_page_table::walk(env.host, env.tables[1].root,
                                                  env.tables[1].levels, base, ACCESS_READ, 1);
        ring_phys.push_back(slot.phys);
        void'(env.tables[1].map_buffer(buffer_iova + 64'(r) * 64'h10_0000, 256 * 2048));
        env.queue_assign(pairs[r], 1, r);
        env.ring_setup(pairs[r], 0, base, 8, 1, 1);
        env.flow_command(1, udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 16'(4000 + r), 16'd2000),
                         ACT_DELIVER, r, FLOW_OP_INSERT, 16'(r + 1));
        env.responder.hold_range(slot.phys, 4096);
      end

      // Held low from its reset: at most 2 reads, before and after they are late
      limit_post(pairs, 0, 64);
      limit_watch(ring_phys, 0, 2 * LATE_READ_CYCLES, peak);
      issued = ring_reads_issued(ring_phys, 0);
      $display("%s: after reset, %0d descriptor reads issued, at most %0d pending at once",
               name, issued, peak);
      hep_check::ok(peak <= HELD_LOW_READS,
                    $sformatf("%0d descriptor reads of a VF held low after its reset", peak));
      hep_check::ok(peak >= 1, "no descriptor read of the VF after its reset");

      // Late reads do not release it. The first read that returns in time does.
      env.responder.release_holds();
      start = env.vif.cycle;
      while (ring_reads_issued(ring_phys, 0) < 32 || ring_reads_pending(ring_phys, 0) > 0) begin
        if (env.vif.cycle > start + 40000) break;
        env.wait_cycles(16);
      end
      $display("%s: after the release at cycle %0d:%s", name, start, ring_reads_text(ring_phys));
      hep_check::equal(ring_reads_issued(ring_phys, 0), 32, "descriptor reads of 64 descriptors on 4 rings");
      hep_check::equal(ring_reads_pending(ring_phys, 0), 0, "descriptor reads still pending");

      // Released: reads in time of a second batch go out past the low limit
      foreach (ring_phys[r]) env.responder.hold_range(ring_phys[r], 4096);
      limit_post(pairs, 64, 64);
      limit_watch(ring_phys, 64, LATE_READ_CYCLES - 200, peak);
      $display("%s: released, at most %0d reads of the second batch pending at once:%s", name, peak,
               ring_reads_text(ring_phys));
      hep_check::ok(peak > HELD_LOW_READS,
                    $sformatf("a released VF holds only %0d descriptor reads of 4 rings", peak));

      // Late again: the third batch starts with at most 2 reads until one
      // returns in time, and the rings then fetch again
      env.wait_cycles(2 * LATE_READ_CYCLES);
      limit_post(pairs, 128, 64);
      env.wait_cycles(64);
      hep_check::equal(ring_reads_issued(ring_phys, 128), 0,
                       "reads of the third batch while the late reads are held");
      env.responder.release_holds();
      start = env.vif.cycle;
      peak = 0;
      first_done = 0;
      third_issued = 0;
      while (env.vif.cycle < start + 20000) begin
        int pending = ring_reads_pending(ring_phys, 128);
        int done = ring_reads_issued(ring_phys, 128) - pending;
        if (done == 0 && pending > peak) peak = pending;
        if (done > 0 && first_done == 0) first_done = env.vif.cycle;
        if (first_done != 0 && third_issued == 0 && ring_reads_issued(ring_phys, 128) > HELD_LOW_READS)
          third_issued = env.vif.cycle;
        if (ring_reads_issued(ring_phys, 128) == 32 && pending == 0) break;
        env.wait_cycles(1);
      end
      $display("%s: after late reads, at most %0d reads of the third batch pending before one returned, third read %0d cycles after the first return",
               name, peak, (third_issued > first_done) ? third_issued - first_done : 0);
      hep_check::ok(peak <= HELD_LOW_READS,
                    $sformatf("%0d descriptor reads of a VF held low after a late read", peak));
      hep_check::ok(first_done != 0 && third_issued != 0 && third_issued <= first_done + PROBE_RELEASE_WAIT,
                    $sformatf("third read of the batch %0d cycles after the first one returned",
                              (third_issued > first_done) ? third_issued - first_done : -1));
      hep_check::equal(ring_reads_issued(ring_phys, 128), 32, "descriptor reads of the third batch");

      // Every ring still delivers
      for (int i = 0; i < 12; i++)
        void'(env.send_frame(0, hep_frame::udp4(200 + 8 * i, 12'd100, 32'h0A00_0001, 32'h0A00_0002,
                                                16'(4000 + i % 4), 16'd2000)));
      env.wait_quiet(40000);
      env.check_all();
      foreach (pairs[r])
        expect_register(0, pair_block(pairs[r]) + 20'h10, 3, 64'hFFF,
                        $sformatf("RX_HEAD of pair %0d", pairs[r]));
    endtask

    // =========================================================================
    // rx_caps
    // =========================================================================

    // The model keeps no RX_CTX_CAP, so a frame that a cap of 0 drops gives
    // its descriptor back to the ring and is counted under RX overflow
    function void untake(hep_outcome outcome);
      hep_ring_model ring;
      if (!hep_check::ok(outcome.pair >= 0, "model has no descriptor for a frame of the capped VF"))
        return;
      ring = env.model.rx_ring[outcome.pair];
      ring.used.delete(outcome.index);
      ring.used_count--;
      ring.taken_count--;
      ring.next = outcome.index;
      env.model.overflow(outcome);
    endfunction

    task expect_stored(bit [19:0] offset, bit [63:0] written, bit [63:0] stored, bit [63:0] mask,
                       string what);
      env.mmio_write(0, offset, written);
      expect_register(0, offset, stored, mask, $sformatf("%s written as %0d", what, written));
    endtask

    task pb_status_zero(string when);
      expect_register(0, 20'hA0400, 0, 64'h1FF, {"PB_STATUS of port 0 ", when});
      expect_register(0, 20'hA8400, 0, 64'h1FF, {"PB_STATUS of port 1 ", when});
    endtask

    // Reset values and stored values of the caps, then a VF whose RX_CTX_CAP
    // is 0 and one limited to a single context
    task rx_caps();
      bit [19:0] context_cap = 20'h94000 + 20'(8 * 1);
      bit [19:0] wait_cap = 20'h94400 + 20'(8 * 1);

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);

      expect_register(0, context_cap, 16, 64'h3F, "RX_CTX_CAP at reset");
      expect_register(0, wait_cap, 16, 64'h3F, "RX_WAIT_CAP at reset");
      expect_register(0, 20'hA0000 + 20'(8 * 1), 256, 64'h1FF, "PB_CAP of port 0 at reset");
      expect_register(0, 20'hA8000 + 20'(8 * 1), 256, 64'h1FF, "PB_CAP of port 1 at reset");
      expect_register(0, 20'h10008, 16, 64'h1F, "XL_WALKER_CAP at reset");
      expect_register(0, 20'h90000, 45000, 64'hFFFF_FFFF, "CPL_TIMEOUT at reset");
      expect_register(0, 20'h26000, 256, 64'hFFFF, "QM_WB_TIMER at reset");
      expect_register(0, 20'h26008, 4096, 64'hF_FFFF, "QM_IDLE_TIMER at reset");
      expect_register(0, 20'h98000 + 20'(8 * 1), 0, 64'h1, "TX_PORT at reset");
      pb_status_zero("at reset");

      expect_stored(context_cap, 40, 16, 64'h3F, "RX_CTX_CAP");
      expect_stored(context_cap, 17, 16, 64'h3F, "RX_CTX_CAP");
      expect_stored(context_cap, 5, 5, 64'h3F, "RX_CTX_CAP");
      expect_stored(wait_cap, 0, 1, 64'h3F, "RX_WAIT_CAP");
      expect_stored(wait_cap, 63, 16, 64'h3F, "RX_WAIT_CAP");
      expect_stored(wait_cap, 3, 3, 64'h3F, "RX_WAIT_CAP");
      expect_stored(20'h10008, 0, 1, 64'h1F, "XL_WALKER_CAP");
      expect_stored(20'h10008, 31, 16, 64'h1F, "XL_WALKER_CAP");
      expect_stored(20'h10008, 16, 16, 64'h1F, "XL_WALKER_CAP");

      // A cap of 0 drops every frame of the VF under RX overflow
      rx_ring_up(1, 3, 0, 4, 12, ring_iova, buffer_iova, 2048);
      expect_stored(context_cap, 0, 0, 64'h3F, "RX_CTX_CAP");
      env.wait_cycles(PROBE_FETCH_WAIT);
      for (int i = 0; i < 4; i++)
        untake(env.send_frame(0, hep_frame::udp4(300 + 8 * i, 12'd100, 32'h0A00_0001 + i,
                                                 32'h0A00_0002, 16'(5000 + i), 16'd2000)));
      env.wait_mac_idle(2000);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(3) + 20'h10, 0, 64'hFFF, "RX_HEAD with RX_CTX_CAP 0");
      pb_status_zero("after frames of a VF whose RX_CTX_CAP is 0");

      // One context and one waiting context: frames at line rate wait in the
      // packet buffer and are delivered in order
      env.mmio_write(0, context_cap, 1);
      env.mmio_write(0, wait_cap, 1);
      env.flush_writes();
      send_vlan_frames(100, 10, 700);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(3) + 20'h10, 10, 64'hFFF, "RX_HEAD after 10 frames at one context");
      pb_status_zero("after the frames");
    endtask

    // =========================================================================
    // forward_order
    // =========================================================================

    // Forwarded frames of port from (since index first of its sent list) as
    // they should leave the other port, against what it sent from index seen
    function void check_forward_order(int from, int first, int seen, string what);
      hep_frame expected[$];
      int to = 1 - from;
      foreach (env.model.outcomes[i])
        if (env.model.outcomes[i].kind == OUT_FORWARD && env.model.outcomes[i].port == from &&
            env.model.outcomes[i].frame.id >= first)
          expected.push_back(env.model.outcomes[i].frame);
      if (!hep_check::equal(env.mac_tx[to].received.size() - seen, expected.size(),
                            {what, ": frames forwarded"}))
        return;
      foreach (expected[i])
        if (!hep_check::ok(env.mac_tx[to].received[seen + i].same_bytes(expected[i].bytes),
                           $sformatf("%s: frame %0d on port %0d is not the %0d-th forwarded (%0d bytes seen, %0d expected)",
                                     what, i, to, i, env.mac_tx[to].received[seen + i].length(),
                                     expected[i].length())))
          return;
    endfunction

    function int forward_length(int i);
      case (i % 10)
        0:       return 4000 + $urandom_range(2000);
        1, 4, 7: return 128 + $urandom_range(1390);
        default: return 60 + $urandom_range(67);
      endcase
    endfunction

    // Frames of mixed lengths and verdicts on both ports, first while the MAC
    // of the output port holds off and then under its backpressure. The
    // specification keeps forwarded frames in arrival order.
    task forward_order();
      flow_key_t key = udp_key(2, 32'hC0A8_0001, 32'hC0A8_0002, 16'd53, 16'd5353);
      int first_id;
      int seen[NUM_PORTS];

      bring_up(4);
      env.enable_function(1);
      env.enable_function(2);
      env.enable_function(3);
      env.instance_map(0, 10, 1);
      env.instance_map(0, 20, 2);
      env.instance_map(1, 30, 3);
      env.default_action(1, ACT_FORWARD);
      env.default_action(2, ACT_DROP);
      env.default_action(3, ACT_FORWARD);
      env.flow_command(0, key, ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h0001);
      for (int p = 0; p < NUM_PORTS; p++) env.mac_rx[p].pace = MAC_PACE_LINE_RATE;

      for (int phase = 0; phase < 2; phase++) begin
        string what = phase == 0 ? "held port" : "port under backpressure";
        int frames = phase == 0 ? 40 : 120;
        first_id = hep_frame::next_id;
        foreach (seen[p]) seen[p] = env.mac_tx[p].received.size();
        env.mac_tx[1].ready_percent = phase == 0 ? 0 : 55;
        for (int i = 0; i < frames; i++) begin
          int length = phase == 0 ? forward_length(i) : 60 + $urandom_range(180);
          hep_frame frame;
          case (i % 4)
            0, 2: frame = hep_frame::udp4(length, 12'd10, $urandom, $urandom, 16'(i), 16'd7);
            1:    frame = hep_frame::udp4(length, 12'd20, 32'hC0A8_0001, 32'hC0A8_0002, 16'd53, 16'd5353);
            default: begin
              frame = hep_frame::udp4(length, 12'd20, $urandom, 32'hC0A8_0002, 16'd54, 16'd5353);
              if (i % 8 == 3) begin
                frame = hep_frame::udp4(length, 12'd10, $urandom, $urandom, 16'(i), 16'd7);
                frame.error = 1;
              end
            end
          endcase
          void'(env.send_frame(0, frame));
          void'(env.send_frame(1, hep_frame::udp4(phase == 0 ? forward_length(i + 3) : length,
                                                  12'd30, $urandom, $urandom, 16'(i), 16'd9)));
        end
        env.wait_mac_idle(2000);
        env.mac_tx[1].ready_percent = 100;
        env.wait_quiet(60000);
        env.check_all();
        check_forward_order(0, first_id, seen[1], what);
        check_forward_order(1, first_id, seen[0], what);
        pb_status_zero({"after the ", what});
      end
    endtask

    // =========================================================================
    // fault_queue_full
    // =========================================================================

    function longint unsigned next_link_order();
      return env.host.writes.size() > 0 ? env.host.writes[$].link_order + 1 : 0;
    endfunction

    // Frames into buffers without a present entry, one fault record each.
    // They go one at a time, because records of frames in flight together
    // may be written in any order, and a full queue keeps the first ones.
    task fault_frames(int count);
      for (int i = 0; i < count; i++) begin
        void'(env.send_frame(0, hep_frame::udp4(100 + 4 * i, 12'd100, 32'h0A00_0001 + i,
                                                32'h0A00_0002, 16'(6000 + i), 16'd2000)));
        env.wait_quiet(40000, 100);
      end
    endtask

    task expect_fq_status(bit overflow, longint unsigned dropped, string when);
      bit [63:0] value;
      env.mmio_read(0, 20'h30020, value);
      hep_check::equal(value[0], overflow, {"FQ_STATUS overflow ", when});
      hep_check::equal(value[63:32], dropped, {"FQ_STATUS records dropped ", when});
      hep_check::equal(dropped, env.model.fq_dropped, {"records the model dropped ", when});
    endtask

    // A queue of 16 records fills at 15, drops and counts the rest, and takes
    // records again once FQ_HEAD moves. A masked PF vector 0 keeps its event
    // pending across a rewrite of its entry, and a disabled queue drops.
    task fault_queue_full();
      bit [63:0] base;
      bit [63:0] moved_address = 64'hFEE0_0F00;
      longint unsigned from_order;
      bit [63:0] value;
      int messages;

      bring_up(2);
      env.fault_queue_setup(4);
      env.msix_setup(0, 0);
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      base = env.ring_memory(1, ring_iova, 6);
      env.queue_assign(3, 1, 0);
      env.ring_setup(3, 0, base, 6, 1, 1);
      for (int i = 0; i < 40; i++)
        env.write_descriptor(1, base, i, 64'h0000_0000_7000_0000 + 64'(i) * 4096, 2048);
      env.ring_tail(3, 0, 40);
      env.wait_cycles(PROBE_FETCH_WAIT);

      // 20 faults into a queue that holds 15
      from_order = next_link_order();
      fault_frames(20);
      env.check_all();
      expect_register(0, 20'h30018, 15, 64'hFFF, "FQ_TAIL of a full queue");
      expect_fq_status(1, 5, "after 20 faults");
      messages = messages_to(env.msix_address(0, 0), from_order);
      $display("fault_queue_full: %0d messages on PF vector 0 for 15 records", messages);
      hep_check::ok(messages >= 1 && messages <= 15,
                    $sformatf("%0d messages on PF vector 0 for 15 records", messages));

      // Overflow clears on a write of 1, the count stays
      env.mmio_write(0, 20'h30020, 0);
      expect_fq_status(1, 5, "after a write of 0");
      env.mmio_write(0, 20'h30020, 1);
      expect_fq_status(0, 5, "after a write of 1");

      // Room again once FQ_HEAD moves, and FQ_TAIL wraps
      env.mmio_write(0, 20'h30010, 15);
      fault_frames(3);
      env.check_all();
      expect_register(0, 20'h30018, 2, 64'hFFF, "FQ_TAIL after the wrap");
      expect_fq_status(0, 5, "after records with room");

      // A pending event of a masked vector uses the entry as rewritten
      env.mmio_write(0, 20'hF0008, {31'h0, 1'b1, 16'hC0DE, 8'h00, 8'h00});
      env.flush_writes();
      from_order = next_link_order();
      fault_frames(1);
      env.mmio_read(0, 20'hF8000, value);
      hep_check::equal(value[0], 1, "PBA bit of masked PF vector 0 after a record");
      hep_check::equal(messages_to(env.msix_address(0, 0), from_order), 0,
                       "messages of masked PF vector 0");
      env.mmio_write(0, 20'hF0000, moved_address);
      env.mmio_write(0, 20'hF0008, {32'h0, 32'h0000_BEEF});
      env.wait_cycles(500);
      hep_check::equal(messages_to(moved_address, from_order), 1,
                       "messages to the rewritten entry after the unmask");
      hep_check::equal(messages_to(env.msix_address(0, 0), from_order), 0,
                       "messages to the old entry after the unmask");
      foreach (env.host.writes[i])
        if (env.host.writes[i].address == moved_address && env.host.writes[i].link_order >= from_order)
          hep_check::equal({env.host.writes[i].bytes[3], env.host.writes[i].bytes[2],
                            env.host.writes[i].bytes[1], env.host.writes[i].bytes[0]},
                           32'h0000_BEEF, "data of the message after the rewrite");
      env.mmio_read(0, 20'hF8000, value);
      hep_check::equal(value[0], 0, "PBA bit of PF vector 0 after the message");

      // A disabled queue drops and counts. Earlier messages went to the old entry.
      env.board.messages_from = next_link_order();
      env.mmio_write(0, 20'h30008, 64'h4);
      fault_frames(2);
      env.check_all();
      expect_fq_status(1, 7, "with the queue disabled");
      expect_register(0, 20'h30018, 3, 64'hFFF, "FQ_TAIL with the queue disabled");
    endtask

    // =========================================================================
    // writeback_timer
    // =========================================================================

    // Writes into [start, start + bytes) from link order from_order on
    function void writes_in(bit [63:0] start, longint unsigned bytes, longint unsigned from_order,
                            ref host_write_t found[$]);
      found.delete();
      foreach (env.host.writes[i])
        if (env.host.writes[i].link_order >= from_order && env.host.writes[i].address < start + bytes &&
            env.host.writes[i].address + env.host.writes[i].bytes.size() > start)
          found.push_back(env.host.writes[i]);
    endfunction

    // Cycle of the last data write of the frame in the buffer of slot
    function longint unsigned data_done(bit [63:0] buffer_phys, longint unsigned from_order);
      host_write_t found[$];
      writes_in(buffer_phys, 2048, from_order, found);
      return found.size() > 0 ? found[$].cycle : 0;
    endfunction

    // One writeback TLP for slots first to first + count - 1, and its cycle
    function longint unsigned one_writeback(bit [63:0] ring_phys, int first, int count,
                                            longint unsigned from_order, string what);
      host_write_t found[$];
      writes_in(ring_phys + 16 * first, 16 * count, from_order, found);
      if (!hep_check::equal(found.size(), 1, {what, ": writeback TLPs"})) begin
        foreach (found[i])
          $display("  writeback at %h of %0d bytes in cycle %0d", found[i].address,
                   found[i].bytes.size(), found[i].cycle);
        return 0;
      end
      hep_check::equal(found[0].address, ring_phys + 16 * first, {what, ": writeback address"});
      hep_check::equal(found[0].bytes.size(), 16 * count, {what, ": writeback length"});
      return found[0].cycle;
    endfunction

    // Writebacks wait for QM_WB_TIMER after the oldest completion unless 8 of
    // an aligned group are done
    task writeback_timer();
      string name = "writeback_timer";
      bit [63:0] base;
      bit [63:0] ring_phys;
      bit [63:0] buffer_phys[32];
      longint unsigned from_order;
      longint unsigned first_done;
      longint unsigned last_done;
      longint unsigned written;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      env.mmio_write(0, 20'h26000, PROBE_WB_TIMER);
      expect_register(0, 20'h26000, PROBE_WB_TIMER, 64'hFFFF, "QM_WB_TIMER");
      base = env.ring_memory(1, ring_iova, 5);
      ring_phys = phys_of(1, base);
      env.queue_assign(3, 1, 0);
      env.ring_setup(3, 0, base, 5, 1, 1);
      for (int i = 0; i < 31; i++) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 4096;
        buffer_phys[i] = env.tables[1].map_buffer(buffer, 2048);
        env.write_descriptor(1, base, i, buffer, 2048);
      end
      env.ring_tail(3, 0, 31);
      env.wait_cycles(PROBE_FETCH_WAIT);

      // Three frames, then three more, each group written back by the timer
      for (int group = 0; group < 2; group++) begin
        int first = 3 * group;
        int count = 3;
        from_order = next_link_order();
        send_vlan_frames(100, count, 400);
        env.wait_cycles(PROBE_WB_TIMER + 2000);
        first_done = data_done(buffer_phys[first], from_order);
        written = one_writeback(ring_phys, first, count, from_order,
                                $sformatf("slots %0d to %0d", first, first + count - 1));
        $display("%s: slots %0d to %0d written back %0d cycles after the first frame's data",
                 name, first, first + count - 1, written - first_done);
        hep_check::ok(first_done != 0 && written != 0 &&
                      written + EGRESS_SLACK >= first_done + PROBE_WB_TIMER &&
                      written <= first_done + PROBE_WB_TIMER + PROBE_WB_SLACK,
                      $sformatf("slots %0d to %0d written back %0d cycles after the first frame's data, timer %0d",
                                first, first + count - 1, written - first_done, PROBE_WB_TIMER));
      end

      // Two frames end the first aligned group, and the eight frames of the
      // next group are written back together at once
      from_order = next_link_order();
      send_vlan_frames(100, 10, 300);
      env.wait_cycles(PROBE_WB_TIMER + 2000);
      last_done = data_done(buffer_phys[15], from_order);
      written = one_writeback(ring_phys, 8, 8, from_order, "slots 8 to 15");
      $display("%s: slots 8 to 15 written back %0d cycles after the last frame's data", name,
               written - last_done);
      hep_check::ok(last_done != 0 && written != 0 && written < last_done + PROBE_WB_SLACK,
                    $sformatf("a whole group written back %0d cycles after its last data",
                              written - last_done));

      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(3) + 20'h10, 16, 64'hFFF, "RX_HEAD after 16 frames");
    endtask

    // =========================================================================
    // irq_mod_change
    // =========================================================================

    function void window_check(longint unsigned writeback, longint unsigned message, int interval,
                               string what);
      longint signed delay = longint'(message) - longint'(writeback);
      longint signed earliest = longint'(interval) * 450 - EVENT_SLACK;
      longint signed latest = longint'(interval + 1) * 450 + 32 + EVENT_SLACK + MESSAGE_SLACK;
      $display("irq_mod_change: %s, message %0d cycles after the writeback, window %0d to %0d",
               what, delay, earliest, latest);
      hep_check::ok(writeback > 0 && message > 0 && delay >= earliest && delay <= latest,
                    $sformatf("%s: message %0d cycles after its writeback, window %0d to %0d",
                              what, delay, earliest, latest));
    endfunction

    // IRQ_MOD written while a window is open: the window keeps its expiry,
    // the new interval applies from the next window and the new threshold
    // from the next event
    task irq_mod_change();
      longint unsigned writeback;
      longint unsigned message;
      longint unsigned second;
      int index = 0;
      int messages_before;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      moderation_ring(1, 16);
      env.wait_cycles(2000);

      // Shorter interval written 1,000 cycles into a window of 20 us
      moderation_set(1, 1, 20, 0);
      lone_frame(1, 2, index++, 1, writeback, message);
      window_check(writeback, message, 20, "window of 20 us");
      env.wait_cycles(1000);
      fork
        begin
          env.wait_cycles(1000);
          moderation_set(1, 1, 2, 0);
        end
      join_none
      lone_frame(1, 2, index++, 1, writeback, message);
      window_check(writeback, message, 20, "window of 20 us with 2 us written inside it");
      env.wait_cycles(1000);
      lone_frame(1, 2, index++, 1, writeback, message);
      window_check(writeback, message, 2, "next window after the write");

      // Threshold of 2 written into an open window of 20 us: the next event closes it
      env.wait_cycles(2000);
      moderation_set(1, 1, 20, 0);
      messages_before = messages_to(env.model.msix_address[1][1], 0);
      void'(env.send_frame(0, moderation_frame(1)));
      index++;
      env.wait_cycles(1500);
      hep_check::equal(messages_to(env.model.msix_address[1][1], 0), messages_before,
                       "messages 1,500 cycles into a window of 20 us");
      moderation_set(1, 1, 20, 2);
      lone_frame(1, 2, index++, 1, second, message);
      $display("irq_mod_change: threshold 2 written into the window, message %0d cycles after the second writeback",
               longint'(message) - longint'(second));
      hep_check::ok(second > 0 && message > 0 && message <= second + EVENT_SLACK + MESSAGE_SLACK,
                    $sformatf("message %0d cycles after the event that reached the new threshold",
                              longint'(message) - longint'(second)));
      env.wait_cycles(21 * 450 + 500);
      hep_check::equal(messages_to(env.model.msix_address[1][1], 0), messages_before + 1,
                       "messages for two events of a window closed by the threshold");
      env.wait_quiet(20000);
      env.check_all();
      expect_register(1, 20'h0808, (64'd2 << 16) | 64'd20, 64'hFF_03FF, "IRQ_MOD of VF 1 vector 1");
    endtask

    // =========================================================================
    // idle_return
    // =========================================================================

    // Posts descriptors first to first + count - 1 of the RX ring of pair q
    task idle_post(int q, bit [63:0] base, bit [63:0] buffers, int first, int count);
      for (int i = first; i < first + count; i++)
        env.write_descriptor(1, base, i % 256, buffers + 64'(i % 256) * 2048, 2048);
      env.ring_tail(q, 0, (first + count) % 256);
    endtask

    task idle_frames(int vlan, int count);
      for (int i = 0; i < count; i++)
        void'(env.send_frame(0, hep_frame::udp4(120 + 4 * (i % 32), 12'(vlan), $urandom, $urandom,
                                                16'(i), 16'd2000)));
      env.wait_mac_idle(500);
    endtask

    // Rings idle longer than QM_IDLE_TIMER give back their borrowed chunks,
    // and must fetch those descriptors again after their next hand-out. A TX
    // ring held by its port's hold idles the same way.
    task idle_return();
      bit [63:0] base[2];
      bit [63:0] buffers[2];
      int pairs[2] = '{2, 3};
      hep_driven_ring held;
      longint unsigned drops[NUM_COUNTERS];

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      env.mmio_write(0, 20'h26008, 20'hF_FFFF);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      foreach (pairs[r]) begin
        base[r] = env.ring_memory(1, ring_iova + 64'(r) * 4096, 8);
        buffers[r] = buffer_iova + 64'(r) * 64'h100_0000;
        void'(env.tables[1].map_buffer(buffers[r], 256 * 2048));
        env.queue_assign(pairs[r], 1, r);
        env.ring_setup(pairs[r], 0, base[r], 8, 1, 1);
      end
      env.flow_command(1, udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 16'd7000, 16'd2000),
                       ACT_DELIVER, 1, FLOW_OP_INSERT, 16'h0001);
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = PROBE_FRAME_GAP;

      // 64 descriptors on ring 0 and 4 frames on ring 1, then both idle
      idle_post(pairs[0], base[0], buffers[0], 0, 64);
      idle_post(pairs[1], base[1], buffers[1], 0, 64);
      env.wait_cycles(PROBE_FETCH_WAIT);
      env.mmio_write(0, 20'h26008, PROBE_IDLE_TIMER);
      for (int i = 0; i < 4; i++)
        void'(env.send_frame(0, hep_frame::udp4(140, 12'd100, 32'h0A00_0001, 32'h0A00_0002,
                                                16'd7000, 16'd2000)));
      env.wait_cycles(3 * PROBE_IDLE_TIMER);

      // Past the first chunk of each ring after the idle return
      idle_frames(100, 40);
      for (int i = 0; i < 30; i++)
        void'(env.send_frame(0, hep_frame::udp4(160 + i, 12'd100, 32'h0A00_0001, 32'h0A00_0002,
                                                16'd7000, 16'd2000)));
      env.wait_mac_idle(500);
      env.wait_quiet(60000);
      env.check_all();
      expect_register(0, pair_block(pairs[0]) + 20'h10, 40, 64'hFFF, "RX_HEAD of ring 0 after the idle return");
      expect_register(0, pair_block(pairs[1]) + 20'h10, 34, 64'hFFF, "RX_HEAD of ring 1 after the idle return");

      // Slot 8 lay in a borrowed chunk when ring 0 went idle, so it was read again
      begin
        bit [63:0] slot = phys_of(1, base[0]) + 16 * 8;
        int reads = 0;
        foreach (env.monitor.read_log[i])
          if (env.monitor.read_log[i].first_byte() <= slot &&
              env.monitor.read_log[i].first_byte() + env.monitor.read_log[i].request_bytes() > slot)
            reads++;
        $display("idle_return: slot 8 of ring 0 read %0d times", reads);
        hep_check::ok(reads >= 2, $sformatf("slot 8 of an idle ring read %0d times", reads));
      end

      // Idle again inside a chunk, more descriptors, and past the old tail
      env.wait_cycles(3 * PROBE_IDLE_TIMER);
      idle_post(pairs[0], base[0], buffers[0], 64, 120);
      env.wait_cycles(3 * PROBE_IDLE_TIMER);
      idle_frames(100, 100);
      env.wait_quiet(60000);
      env.check_all();
      expect_register(0, pair_block(pairs[0]) + 20'h10, 140, 64'hFFF, "RX_HEAD of ring 0 after the second idle");

      // TX ring of VF 2 whose function is held while port 0 holds off
      driver = new(env);
      driver.tx_length_min = TXQ_LENGTH;
      driver.tx_length_max = TXQ_LENGTH;
      driver.refill = 0;
      load_ring(2, 0, 1, 5, 30, TXQ_LENGTH, 2048, 0, held);
      env.wait_cycles(2000);
      env.mac_tx[0].ready_percent = 0;
      fork
        driver.run();
      join_none
      driver.fill(held);
      env.wait_cycles(5 * PROBE_IDLE_TIMER);
      env.mac_tx[0].ready_percent = 100;
      load_drain(100000);
      load_checks(2, drops);
      hep_check::equal(held.written_back, 30, "TX writebacks of VF 2 after the hold");
      hep_check::equal(held.frames_ok, 30, "TX frames of VF 2 sent after the hold");
      expect_register(0, 20'h20000 + 20'(64 * held.pair) + 20'h30, held.tail, 64'hFFF, "TX_HEAD of VF 2");
    endtask

    // =========================================================================
    // length_limits
    // =========================================================================

    // Frames and descriptors at the length limits: 9,728 bytes is the longest
    // frame, in both directions and when forwarded, and one byte more is a
    // MAC error on RX and a bad length on TX
    task length_limits();
      int tx_lengths[5] = '{9728, 9729, 9727, 60, 65535};
      int tx_offsets[5] = '{63, 0, 4095, 1, 0};
      int rx_buffers[3] = '{9728, 9727, 9728};
      bit [63:0] base;

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      env.enable_function(2);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 1);
      env.instance_map(1, 200, 2);
      env.default_action(2, ACT_FORWARD);

      // TX on port 1, buffers at odd offsets across pages
      env.mmio_write(0, 20'h98000 + 20'(8 * 1), 1);
      base = env.ring_memory(1, ring_iova, 4);
      env.queue_assign(7, 1, 0);
      env.ring_setup(7, 1, base, 4, 1, 1);
      foreach (tx_lengths[i]) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 64'h1_0000 + 64'(tx_offsets[i]);
        bit [63:0] phys = env.tables[1].map_buffer(buffer, 12288, 1, 0);
        int fill = (tx_lengths[i] > 9729) ? 64 : tx_lengths[i];
        for (int b = 0; b < fill; b++) env.host.write8(phys + b, 8'(b * 13 + i));
        env.write_descriptor(1, base, i, buffer, tx_lengths[i]);
      end
      env.ring_tail(7, 1, 5);

      // RX into buffers of 9,728 and 9,727 bytes through local queue 1
      base = env.ring_memory(1, ring_iova + 64'h1_0000, 4);
      env.queue_assign(3, 1, 1);
      env.ring_setup(3, 0, base, 4, 1, 1);
      foreach (rx_buffers[i]) begin
        bit [63:0] buffer = buffer_iova + 64'h10_0000 + 64'(i) * 64'h4000;
        void'(env.tables[1].map_buffer(buffer, rx_buffers[i]));
        env.write_descriptor(1, base, i, buffer, rx_buffers[i]);
      end
      env.ring_tail(3, 0, 3);
      env.wait_cycles(PROBE_FETCH_WAIT);

      void'(env.send_frame(0, hep_frame::udp4(9728, 12'd100, 32'h0A00_0001, 32'h0A00_0002, 16'd1, 16'd2)));
      void'(env.send_frame(0, hep_frame::udp4(9728, 12'd100, 32'h0A00_0003, 32'h0A00_0002, 16'd1, 16'd2)));
      void'(env.send_frame(0, hep_frame::udp4(9729, 12'd100, 32'h0A00_0004, 32'h0A00_0002, 16'd1, 16'd2)));
      void'(env.send_frame(0, hep_frame::udp4(9727, 12'd100, 32'h0A00_0005, 32'h0A00_0002, 16'd1, 16'd2)));
      void'(env.send_frame(1, hep_frame::udp4(9728, 12'd200, 32'h0A00_0006, 32'h0A00_0002, 16'd1, 16'd2)));
      void'(env.send_frame(1, hep_frame::udp4(9729, 12'd200, 32'h0A00_0007, 32'h0A00_0002, 16'd1, 16'd2)));
      void'(env.send_frame(1, hep_frame::udp4(60, 12'd200, 32'h0A00_0008, 32'h0A00_0002, 16'd1, 16'd2)));
      env.wait_quiet(60000);
      env.check_all();
      expect_register(0, pair_block(7) + 20'h30, 5, 64'hFFF, "TX_HEAD after the length limits");
      expect_register(0, pair_block(3) + 20'h10, 3, 64'hFFF, "RX_HEAD after the length limits");
      hep_check::equal(env.mac_tx[1].received.size(), 3, "host frames sent on port 1");
      hep_check::equal(env.mac_tx[0].received.size(), 2, "frames forwarded to port 0");
      pb_status_zero("after the longest frames");
    endtask

    // =========================================================================
    // pb_cap_boundary
    // =========================================================================

    // With every read of VF 1 held, its frames stay in the packet buffer. A
    // frame is dropped only when the function already holds more than
    // PB_CAP blocks, so of one-block frames PB_CAP + 1 are kept.
    task pb_cap_boundary();
      int cap = 4;
      int frames = 10;
      hep_outcome outcome;
      bit [63:0] status;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      env.mmio_write(0, 20'hA0000 + 20'(8 * 1), cap);
      expect_register(0, 20'hA0000 + 20'(8 * 1), cap, 64'h1FF, "PB_CAP of VF 1 on port 0");
      env.responder.hold_function[1] = 1;
      rx_ring_up(1, 3, 0, 4, 12, ring_iova, buffer_iova, 2048);
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = PROBE_FRAME_GAP;
      env.wait_cycles(500);

      for (int i = 0; i < frames; i++) begin
        outcome = env.send_frame(0, hep_frame::udp4(200, 12'd100, 32'h0A00_0001 + i, 32'h0A00_0002,
                                                    16'(i), 16'd2000));
        if (i > cap) untake(outcome);
      end
      env.wait_mac_idle(500);
      env.mmio_read(0, 20'hA0400, status);
      $display("pb_cap_boundary: %0d one-block frames with PB_CAP %0d, %0d blocks held",
               frames, cap, status[8:0]);
      hep_check::equal(status[8:0], cap + 1, "PB_STATUS of port 0 with the reads held");

      env.responder.release_holds();
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(3) + 20'h10, cap + 1, 64'hFFF, "RX_HEAD after the held frames");
      pb_status_zero("after the release");
    endtask

    // =========================================================================
    // vf_flr_tx_parked_both
    // =========================================================================

    // Frames of VF f's ring admitted so far: those whose first read was issued
    function int parked_admitted(int f, bit [63:0] first_iova, int count);
      int admitted = 0;
      for (int k = 0; k < count; k++) begin
        bit [63:0] phys;
        if (!env.model.translate_quiet(f, first_iova + 64'(k) * 4096, ACCESS_READ, phys)) continue;
        foreach (env.monitor.read_log[i])
          if (env.monitor.read_log[i].requester_id[7:0] == f &&
              env.monitor.read_log[i].first_byte() == phys) begin
            admitted++;
            break;
          end
      end
      return admitted;
    endfunction

    // Host frames on port 0 with sequence numbers from first on, count of
    // them, must leave whole and in order
    function void parked_order(longint unsigned first, int count, string what);
      longint signed previous = -1;
      int seen = 0;
      foreach (env.mac_tx[0].received[i]) begin
        longint unsigned number = txq_sequence(env.mac_tx[0].received[i]);
        if (number < first || number >= first + count) continue;
        hep_check::ok(longint'(number) > previous,
                      $sformatf("%s: frame %0d sent after frame %0d", what, number - first,
                                previous - longint'(first)));
        previous = longint'(number);
        seen++;
      end
      hep_check::equal(seen, count, {what, ": frames sent on port 0"});
    endfunction

    // VF 1 and VF 2 each post 24 frames on port 0 at once, and the first
    // frame of each waits for a held read, so that both rings reach the
    // ring cap and their later descriptors share the parking queue. The MAC
    // holds off. VF 2 is reset, its read returns 1,500 cycles later, and VF
    // 1's read and the port are released once VF 2's reset is over.
    task vf_flr_tx_parked_both();
      string name = "vf_flr_tx_parked_both";
      hep_driven_ring rings[2];
      bit [63:0] held_iova[2];
      bit [63:0] held_phys[2];
      longint unsigned first[2];
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned flr_at;
      longint unsigned step3_end;
      int cap_frames = 1 + RING_CAP_CHUNKS / ((TXQ_LENGTH + 255) / 256);

      for (int p = 0; p < NUM_PORTS; p++) begin
        env.mac_tx[p].ready_percent = 100;
        env.mac_tx[p].line_rate = 1;
        env.mac_tx[p].gap_bytes = 20;
      end
      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      driver = new(env);
      driver.tx_length_min = TXQ_LENGTH;
      driver.tx_length_max = TXQ_LENGTH;
      driver.refill = 0;
      foreach (rings[r]) begin
        load_ring(r + 1, 0, 1, 5, PROBE_PARK_FRAMES, TXQ_LENGTH, 4096, 0, rings[r]);
        held_iova[r] = pair_buffer_iova(rings[r].pair, 1);
        held_phys[r] = env.tables[r + 1].map_buffer(held_iova[r], 4096);
        env.responder.hold_range(held_phys[r], 4096);
      end
      env.wait_cycles(2000);

      env.mac_tx[0].ready_percent = 0;
      fork
        driver.run();
      join_none
      foreach (rings[r]) begin
        first[r] = driver.tx_sequence;
        driver.fill(rings[r]);
      end
      env.wait_cycles(TXQ_READ_WAIT);
      foreach (rings[r]) begin
        int admitted = parked_admitted(r + 1, held_iova[r], PROBE_PARK_FRAMES);
        $display("%s: %0d frames of VF %0d issued their reads", name, admitted, r + 1);
        hep_check::ok(admitted >= 3 && admitted <= cap_frames,
                      $sformatf("%0d frames of VF %0d admitted behind a frame that is not whole, the ring cap allows %0d",
                                admitted, r + 1, cap_frames));
      end

      // FLR of VF 2, then its read returns
      driver.collect(rings[1]);
      rings[1].halted = 1;
      env.vf_flr(2);
      flr_at = env.vif.cycle;
      env.monitor.silent_from[2] = flr_at + QUIESCE_BOUND;
      env.model.abort_used(env.model.tx_ring[rings[1].pair], 2);
      env.wait_cycles(PROBE_HOLD_AFTER);
      env.responder.release_holds();
      env.responder.hold_range(held_phys[0], 4096);
      while (env.responder.pending_for(2) > 0 && env.vif.cycle < flr_at + 20000) env.wait_cycles(4);
      hep_check::equal(env.responder.pending_for(2), 0, "reads of VF 2 still pending after the hold");
      step3_end = env.rc.completion_done.exists(2) ? env.rc.completion_done[2] : flr_at;
      flr_wait(2, step3_end, name);
      hep_check::ok(env.responder.held_count() > 0, "VF 1's first read no longer held at the end of VF 2's reset");

      // VF 1's read and the port go free
      env.wait_cycles(2000);
      env.responder.release_holds();
      env.mac_tx[0].ready_percent = 100;
      load_drain(200000);
      load_checks(3, drops);
      parked_order(first[0], PROBE_PARK_FRAMES, "VF 1");
      foreach (env.mac_tx[0].received[i]) begin
        longint unsigned number = txq_sequence(env.mac_tx[0].received[i]);
        if (number >= first[1] && number < first[1] + PROBE_PARK_FRAMES)
          hep_check::ok(env.mac_tx[0].received[i].sof_cycle < flr_at,
                        $sformatf("frame %0d of VF 2 started on port 0 after its FLR", number - first[1]));
      end
      expect_ring_reset(rings[1].pair, 1, "TX ring of VF 2 after its FLR");
      expect_register(0, 20'h20000 + 20'(64 * rings[0].pair) + 20'h30, rings[0].tail, 64'hFFF,
                      "TX HEAD of VF 1");
      hep_check::equal(rings[0].frames_ok, PROBE_PARK_FRAMES, "writebacks of VF 1 with status OK");
      $display("%s: drops by reason:%s", name, drop_text(drops));
    endtask

    // =========================================================================
    // vf_flr_tx_midframe
    // =========================================================================

    // VF 2's first 9,216-byte frame has begun on port 0 when the MAC holds
    // off, and VF 2 is reset. The reset must not wait for the port, and the
    // frame must leave whole once the MAC takes beats again. The frame's
    // TX sent count is left open, because the specification reports its
    // outcome at the quiesce.
    task vf_flr_tx_midframe();
      string name = "vf_flr_tx_midframe";
      int length = 9216;
      hep_driven_ring ring;
      hep_driven_ring again;
      hep_frame cut;
      longint unsigned flr_at;
      longint unsigned step3_end;
      longint unsigned start;
      longint unsigned values[NUM_COUNTERS];
      longint unsigned drops[NUM_COUNTERS];
      bit done;

      env.mac_tx[0].ready_percent = 100;
      env.mac_tx[0].line_rate = 1;
      env.mac_tx[0].gap_bytes = 20;
      bring_up(4);
      env.fault_queue_setup();
      vf_up(2);
      driver = new(env);
      driver.tx_length_min = length;
      driver.tx_length_max = length;
      driver.refill = 0;
      load_ring(2, 0, 1, 4, 4, length, 12288, 0, ring);
      env.wait_cycles(2000);
      fork
        driver.run();
      join_none
      driver.fill(ring);

      // Hold off in the middle of the first frame
      start = env.vif.cycle;
      while (!env.mac_tx[0].in_frame && env.vif.cycle < start + 20000) env.wait_cycles(1);
      if (!hep_check::ok(env.mac_tx[0].in_frame, "no frame of VF 2 started on port 0")) return;
      env.wait_cycles(60);
      env.mac_tx[0].ready_percent = 0;
      env.wait_cycles(2);
      hep_check::ok(env.mac_tx[0].in_frame && env.mac_tx[0].received.size() == 0,
                    "the first frame ended before the MAC held off");
      cut = env.model.tx_ring[ring.pair].used.exists(0) ? env.model.tx_ring[ring.pair].used[0].frame : null;

      // FLR of VF 2 with its frame stopped on MAC TX
      driver.collect(ring);
      ring.halted = 1;
      env.vf_flr(2);
      flr_at = env.vif.cycle;
      env.monitor.silent_from[2] = flr_at + QUIESCE_BOUND;
      env.model.abort_used(env.model.tx_ring[ring.pair], 2);
      while (env.responder.pending_for(2) > 0 && env.vif.cycle < flr_at + 20000) env.wait_cycles(4);
      step3_end = (env.rc.completion_done.exists(2) && env.rc.completion_done[2] > flr_at) ?
                  env.rc.completion_done[2] : flr_at;
      flr_wait(2, step3_end, name);
      hep_check::ok(env.mac_tx[0].in_frame && env.mac_tx[0].received.size() == 0,
                    "the stopped frame ended while the MAC held off");
      env.wait_cycles(TXQ_BUSY_AFTER);

      // The stopped frame ends whole and alone
      env.mac_tx[0].ready_percent = 100;
      env.wait_cycles(3000);
      if (hep_check::equal(env.mac_tx[0].received.size(), 1, "frames on port 0 after the MAC resumed") &&
          hep_check::ok(cut != null, "model holds no frame for VF 2's first descriptor"))
        hep_check::ok(env.mac_tx[0].received[0].same_bytes(cut.bytes),
                      $sformatf("frame on port 0 of %0d bytes is not VF 2's first frame",
                                env.mac_tx[0].received[0].length()));
      env.mac_tx[0].received.delete();
      env.snapshot(2, values, done);
      if (done)
        for (int c = 0; c < NUM_COUNTERS; c++)
          if (c == CNT_TX_SENT)
            hep_check::ok(values[c] <= 1, $sformatf("TX sent of VF 2 reads %0d", values[c]));
          else
            hep_check::equal(values[c], env.model.counters[2][c],
                             $sformatf("counter %0d of row 2 after the FLR", c));
      $display("%s: the stopped frame counted %0d times as TX sent", name, values[CNT_TX_SENT]);
      env.model.counters[2][CNT_TX_SENT] = values[CNT_TX_SENT];
      expect_ring_reset(ring.pair, 1, "TX ring of VF 2 after its FLR");

      // VF 2 again, with frames of the same length
      env.monitor.silent_from.delete(2);
      vf_up(2);
      driver.stopped = 1;
      env.wait_cycles(8);
      driver = new(env);
      driver.tx_length_min = length;
      driver.tx_length_max = length;
      driver.refill = 0;
      load_ring(2, 0, 1, 4, 4, length, 12288, 0, again);
      fork
        driver.run();
      join_none
      driver.fill(again);
      load_drain(100000);
      load_checks(2, drops);
      hep_check::equal(again.frames_ok, 4, "frames of VF 2 sent after its reset");
    endtask

    // =========================================================================
    // msix_function_mask
    // =========================================================================

    // Sends one frame into pair 2 of VF 1 and waits for its writeback
    task mask_frame(int index, output longint unsigned writeback);
      int mark = env.host.writes.size();
      int found;
      void'(env.send_frame(0, moderation_frame(1)));
      wait_write_in(env.board.ring_slot_phys(1, env.model.rx_ring[2], index), 16, mark, 20000, found);
      writeback = (found >= 0) ? env.host.writes[found].cycle : 0;
      hep_check::ok(found >= 0, $sformatf("no writeback of descriptor %0d", index));
    endtask

    task expect_pba(bit expected, string what);
      expect_register(1, 20'h01800, 64'(expected) << 1, 64'h2, {"PBA bit of VF 1 vector 1 ", what});
    endtask

    // Events while Function Mask is set or MSI-X Enable is clear close the
    // window at once and set the PBA bit, and the message follows the clear
    // of the mask or the set of enable. A VF reset discards a pending bit.
    task msix_function_mask();
      bit [63:0] message = env.msix_address(1, 1);
      longint unsigned writeback;
      int mark;
      longint unsigned order;
      int found;
      int index = 0;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      moderation_ring(1, 16);
      moderation_set(1, 1, 20, 0);
      env.wait_cycles(2000);

      for (int part = 0; part < 2; part++) begin
        string what = (part == 0) ? "with Function Mask set" : "with MSI-X Enable clear";
        env.cfg_write(1, 12'h080, (part == 0) ? 32'hC000_0000 : 32'h0000_0000, 4'b1100);
        mark = env.host.writes.size();
        order = next_link_order();
        mask_frame(index++, writeback);
        env.wait_cycles(EVENT_SLACK + MESSAGE_SLACK);
        expect_pba(1, {"right after an event ", what});
        env.wait_cycles(1000);
        hep_check::equal(messages_to(message, order), 0, {"messages ", what});
        mark = env.host.writes.size();
        order = next_link_order();
        env.cfg_write(1, 12'h080, 32'h8000_0000, 4'b1100);
        wait_write_in(message, 4, mark, 2000, found);
        hep_check::ok(found >= 0, {"no message within 2,000 cycles once the mask is gone, ", what});
        env.wait_cycles(100);
        expect_pba(0, {"after the message ", what});
        env.wait_cycles(21 * 450);
        hep_check::equal(messages_to(message, order), 1,
                         {"messages for one event ", what});
      end
      env.wait_quiet(20000);
      env.check_all();
      retire_checked();

      // A pending bit does not survive the VF's reset
      env.mmio_write(1, 20'h01018, {31'h0, 1'b1, 16'hC0DE, 8'd1, 8'd1});
      env.flush_writes();
      mask_frame(index++, writeback);
      env.wait_cycles(200);
      expect_pba(1, "of a masked vector");
      env.vf_flr(1);
      env.wait_cycles(4000);
      retire_checked();
      mark = env.host.writes.size();
      order = next_link_order();
      vf_up(1);
      moderation_ring(1, 16);
      expect_pba(0, "after the VF's reset");
      env.wait_cycles(2000);
      hep_check::equal(messages_to(message, order), 0,
                       "messages after the VF's reset for the event before it");
      mask_frame(0, writeback);
      wait_write_in(message, 4, mark, 2000, found);
      hep_check::ok(found >= 0, "no message for the first event after the VF's reset");
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // =========================================================================
    // late_completion
    // =========================================================================

    // A TX read that the host holds past CPL_TIMEOUT fails its frame, and its
    // completion comes back 4,500 cycles after the request, inside the
    // quarantine, while many later reads cycle through the TX tags. The tag
    // is not granted again within twice CPL_TIMEOUT of its allocation, the
    // late completion is counted as unexpected, and every other frame is
    // sent with its own data.
    task late_completion();
      int timeout = 3000;
      int q = 7;
      int frames = 120;
      bit [63:0] base;
      bit [63:0] held_phys;
      bit [63:0] value;
      longint unsigned unexpected_before;
      longint unsigned request_cycle = 0;
      longint unsigned status_cycle;
      bit [7:0] held_tag;
      int found;
      int mark;
      hep_outcome held;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.mmio_write(0, 20'h90000, timeout);
      env.responder.split_percent = 0;
      env.mac_tx[0].ready_percent = 100;
      base = env.ring_memory(1, ring_iova, 8);
      env.queue_assign(q, 1, 0);
      env.ring_setup(q, 1, base, 8, 1, 1);
      for (int i = 0; i <= frames; i++) begin
        int length = (i == 0) ? 200 : 1500;
        bit [63:0] buffer = buffer_iova + 64'(i) * 4096;
        bit [63:0] phys = env.tables[1].map_buffer(buffer, 4096, 1, 0);
        for (int b = 0; b < length; b++) env.host.write8(phys + b, 8'(b * 7 + i));
        env.write_descriptor(1, base, i, buffer, length);
        if (i == 0) held_phys = phys;
      end
      env.mmio_read(0, 20'h90008, value);
      unexpected_before = value[47:32];
      env.cfg_write(0, 12'h104, '1);

      // The held frame first, and the model told that its read fails
      env.responder.hold_range(held_phys, 4096);
      mark = env.host.writes.size();
      env.ring_tail(q, 1, 1);
      held = env.model.tx_ring[q].used[0];
      held.kind = OUT_TX_FAILED;
      held.wb_status = DESC_ST_READ_ERROR;
      held.wb_length = 0;
      held.frame = null;
      env.model.counters[1][CNT_TX_SENT]--;
      env.model.counters[1][CNT_TX_ERROR]++;
      held.counter = CNT_TX_ERROR;
      while (request_cycle == 0 && env.vif.cycle < 20000) begin
        foreach (env.monitor.read_log[i])
          if (env.monitor.read_log[i].first_byte() == held_phys) begin
            request_cycle = env.monitor.read_log[i].cycle;
            held_tag = env.monitor.read_log[i].tag;
          end
        env.wait_cycles(1);
      end
      if (!hep_check::ok(request_cycle != 0, "no read of the held frame")) return;

      // Its writeback with status 3 after the timeout and the sweep
      wait_write_in(env.board.ring_slot_phys(1, env.model.tx_ring[q], 0), 16, mark, 3 * timeout, found);
      status_cycle = (found >= 0) ? env.host.writes[found].cycle : 0;
      $display("late_completion: read of tag %0d at cycle %0d, status 3 writeback %0d cycles later",
               held_tag, request_cycle, status_cycle - request_cycle);
      hep_check::ok(found >= 0 && status_cycle + EGRESS_SLACK >= request_cycle + timeout &&
                    status_cycle <= request_cycle + timeout + SWEEP_CYCLES + int'(QM_WB_TIMER_RESET) + 300,
                    $sformatf("writeback of the timed-out frame %0d cycles after its read",
                              (found >= 0) ? status_cycle - request_cycle : 0));

      // Many reads while the tag is in quarantine, then the late completion
      env.ring_tail(q, 1, frames + 1);
      while (env.vif.cycle < request_cycle + 4500) env.wait_cycles(4);
      env.responder.release_holds();
      env.wait_quiet(100000);
      env.check_all();

      foreach (env.monitor.read_log[i])
        if (env.monitor.read_log[i].tag == held_tag && env.monitor.read_log[i].cycle > request_cycle) begin
          $display("late_completion: tag %0d next used %0d cycles after the timed-out read", held_tag,
                   env.monitor.read_log[i].cycle - request_cycle);
          hep_check::ok(env.monitor.read_log[i].cycle + EGRESS_SLACK >= request_cycle + 2 * timeout,
                        $sformatf("tag %0d granted again %0d cycles after a read that timed out, CPL_TIMEOUT %0d",
                                  held_tag, env.monitor.read_log[i].cycle - request_cycle, timeout));
          break;
        end
      env.mmio_read(0, 20'h90008, value);
      hep_check::equal(value[47:32] - unexpected_before, 1, "unexpected completions after the late one");
      env.cfg_expect(0, 12'h104, 32'h0001_0000, 32'h0001_0000, "AER unexpected completion status");
      expect_register(0, pair_block(q) + 20'h30, frames + 1, 64'hFFF, "TX_HEAD after the frames");
    endtask

    // =========================================================================
    // desc_read_error
    // =========================================================================

    // Waits for the error bit of a ring and for a message of vector 1 of VF 1
    task ring_error_seen(int q, bit tx, int mark, string what);
      bit [19:0] control = pair_block(q) + (tx ? 20'h28 : 20'h08);
      bit [63:0] value = 0;
      longint unsigned start = env.vif.cycle;
      int found;
      while (!value[31] && env.vif.cycle < start + 20000) begin
        env.wait_cycles(64);
        env.mmio_read(0, control, value);
      end
      hep_check::ok(value[31], {what, ": error bit not set after a failed descriptor read"});
      wait_write_in(env.msix_address(1, 1), 4, mark, 2000, found);
      hep_check::ok(found >= 0, {what, ": no message on the ring's vector after the error"});
    endtask

    // Disables the ring, waits for busy to clear and enables it again
    task ring_restart(int q, bit tx, bit [63:0] base, string what);
      bit [19:0] control = pair_block(q) + (tx ? 20'h28 : 20'h08);
      bit [63:0] value;
      int polls = 0;
      env.mmio_write(0, control, 64'h0101_0005);
      do begin
        env.mmio_read(0, control, value);
        polls++;
      end while (value[30] && polls < PROBE_BUSY_POLLS);
      hep_check::ok(!value[30], {what, ": busy never clears"});
      env.mmio_write(0, control, 64'h0101_0105);
      expect_register(0, control, 64'h0101_0105, 64'h811F_010F, {what, ": control after enable"});
      expect_register(0, control + 8, 0, 64'hFFF, {what, ": HEAD after enable"});
      expect_register(0, control + 16, 0, 64'hFFF, {what, ": TAIL after enable"});
    endtask

    // A descriptor read fails while reads of later descriptors of the ring
    // are in flight behind it. The ring hands out nothing more, neither the
    // descriptors already in the store nor those read after it, until it is
    // enabled again, and then only what is posted anew.
    task desc_read_error();
      bit [63:0] rx_base;
      bit [63:0] tx_base;
      int rx_q = 3;
      int tx_q = 4;
      int mark;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);

      // RX ring of 32: the read of descriptors 8 to 15 fails
      rx_base = env.ring_memory(1, ring_iova, 5);
      env.queue_assign(rx_q, 1, 0);
      env.ring_setup(rx_q, 0, rx_base, 5, 1, 1);
      void'(env.tables[1].map_buffer(buffer_iova, 32 * 4096));
      for (int i = 0; i < 31; i++) env.write_descriptor(1, rx_base, i, buffer_iova + 64'(i) * 4096, 2048);
      env.host.inject(phys_of(1, rx_base) + 16 * 8, 16, INJECT_UR, 1);
      mark = env.host.writes.size();
      env.ring_tail(rx_q, 0, 31);
      ring_error_seen(rx_q, 0, mark, "RX ring");
      env.model.stop_ring(env.model.rx_ring[rx_q]);
      send_vlan_frames(100, 4, 300);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(rx_q) + 20'h10, 0, 64'hFFF, "RX_HEAD of the stopped ring");

      // After enable, descriptors posted anew with other buffers
      ring_restart(rx_q, 0, rx_base, "RX ring");
      void'(env.tables[1].map_buffer(buffer_iova + 64'h100_0000, 16 * 4096));
      for (int i = 0; i < 12; i++)
        env.write_descriptor(1, rx_base, i, buffer_iova + 64'h100_0000 + 64'(i) * 4096, 2048);
      env.ring_tail(rx_q, 0, 12);
      env.wait_cycles(PROBE_FETCH_WAIT);
      send_vlan_frames(100, 12, 500);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(rx_q) + 20'h10, 12, 64'hFFF, "RX_HEAD after the restart");

      // TX ring of 32: descriptors 0 to 7 sent, then the read of 8 to 15 fails
      tx_base = env.ring_memory(1, ring_iova + 64'h1_0000, 5);
      env.queue_assign(tx_q, 1, 1);
      env.ring_setup(tx_q, 1, tx_base, 5, 1, 1);
      for (int i = 0; i < 31; i++) begin
        bit [63:0] buffer = buffer_iova + 64'h200_0000 + 64'(i) * 4096;
        bit [63:0] phys = env.tables[1].map_buffer(buffer, 4096, 1, 0);
        for (int b = 0; b < 600; b++) env.host.write8(phys + b, 8'(b + 3 * i));
        env.write_descriptor(1, tx_base, i, buffer, 600);
      end
      env.ring_tail(tx_q, 1, 8);
      env.wait_quiet(40000);
      env.check_all();
      env.host.inject(phys_of(1, tx_base) + 16 * 8, 16, INJECT_CA, 1);
      env.model.stop_ring(env.model.tx_ring[tx_q]);
      mark = env.host.writes.size();
      env.ring_tail(tx_q, 1, 31);
      ring_error_seen(tx_q, 1, mark, "TX ring");
      env.wait_cycles(3000);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(tx_q) + 20'h30, 8, 64'hFFF, "TX_HEAD of the stopped ring");

      // After enable, three frames posted anew
      ring_restart(tx_q, 1, tx_base, "TX ring");
      for (int i = 0; i < 3; i++)
        env.write_descriptor(1, tx_base, i, buffer_iova + 64'h200_0000 + 64'(20 + i) * 4096, 600);
      env.ring_tail(tx_q, 1, 3);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(tx_q) + 20'h30, 3, 64'hFFF, "TX_HEAD after the restart");
    endtask

    // =========================================================================
    // memory_enable
    // =========================================================================

    function void raw_write(int f, bit [19:0] offset, bit [63:0] value);
      byte unsigned bytes[$];
      for (int i = 0; i < 8; i++) bytes.push_back(value[8*i +: 8]);
      env.mmio_write_raw(env.bar_address(f, offset), bytes);
    endfunction

    task expect_ur_read(int f, bit [19:0] offset, string what);
      bit [63:0] data;
      bit [2:0] status;
      env.mmio_read_raw(env.bar_address(f, offset), 8, data, status);
      hep_check::equal(status, 3'b001, {what, ": read completion status"});
    endtask

    // With VF MSE or the PF's Memory Space Enable clear, the function's BAR
    // answers reads with UR and drops writes, while its DMA and messages go on
    task memory_enable();
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      rx_ring_up(1, 3, 0, 5, 20, ring_iova, buffer_iova, 2048);
      env.mmio_write(1, 20'h0810, 64'h3);
      env.wait_cycles(PROBE_FETCH_WAIT);
      env.cfg_write(0, 12'h104, '1);

      // VF MSE clear
      env.cfg_write(0, 12'h158, 32'h0000_0011, 4'b0001);
      expect_ur_read(1, 20'h0000, "VF_ID with VF MSE clear");
      expect_ur_read(1, 20'h0810, "IRQ_MOD with VF MSE clear");
      raw_write(1, 20'h0810, 64'h7);
      raw_write(1, 20'h0418, 19);
      send_vlan_frames(100, 6, 300);
      env.wait_quiet(40000);
      env.cfg_expect(0, 12'h104, 32'h0010_0000, 32'h0010_0000, "AER unsupported request status");
      env.cfg_write(0, 12'h158, 32'h0000_0019, 4'b0001);
      expect_register(1, 20'h0810, 64'h3, 64'hFF_03FF, "IRQ_MOD after a write with VF MSE clear");
      expect_register(1, 20'h0418, 20, 64'hFFF, "RX_TAIL after a write with VF MSE clear");
      expect_register(1, 20'h0410, 6, 64'hFFF, "RX_HEAD of frames delivered with VF MSE clear");
      env.check_all();

      // PF Memory Space Enable clear
      env.cfg_write(0, 12'h104, '1);
      env.cfg_write(0, 12'h004, 32'h0000_0104);
      expect_ur_read(0, 20'h0000, "HEP_ID with Memory Space Enable clear");
      raw_write(0, 20'h20018 + 20'(64 * 3), 2);
      send_vlan_frames(100, 6, 400);
      env.wait_cycles(2000);
      env.cfg_expect(0, 12'h104, 32'h0010_0000, 32'h0010_0000, "AER unsupported request status of the PF");
      env.cfg_write(0, 12'h004, 32'h0000_0106);
      expect_register(0, pair_block(3) + 20'h18, 20, 64'hFFF, "RX_TAIL after a PF write with Memory Space Enable clear");
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, pair_block(3) + 20'h10, 12, 64'hFFF, "RX_HEAD after the frames");
    endtask

    // =========================================================================
    // flr_walk_held
    // =========================================================================

    // VF 1's TX buffers are looked up while the host holds every read of the
    // VF, half of them in pages that are not present, and VF 1 gets an FLR.
    // Lookups that the reset refuses write no fault record, and the reset
    // ends within 2,048 cycles of the held reads' completions.
    task flr_walk_held();
      int tx_pair = 6;
      int frames = 8;
      bit [63:0] tx_base;
      bit [63:0] ring_phys;
      bit [63:0] value;
      longint unsigned start;
      longint unsigned last_read;
      hep_ring_model ring;

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      env.instance_map(0, 20, 2);
      env.default_action(2, ACT_DELIVER, 0);
      rx_ring_up(2, 8, 0, 6, 40, ring_iova, buffer_iova, 2048);

      // Even frames in mapped cold pages, odd ones in a region with no tables
      tx_base = env.ring_memory(1, ring_iova + 64'h1_0000, 4);
      ring_phys = phys_of(1, tx_base);
      env.queue_assign(tx_pair, 1, 0);
      env.ring_setup(tx_pair, 1, tx_base, 4, 1, 1);
      for (int i = 0; i < frames; i++) begin
        bit [63:0] buffer = (i % 2 == 0) ? buffer_iova + 64'h100_0000 + 64'(i) * 16384
                                         : 64'h0000_0040_0000_0000 + 64'(i) * 16384;
        if (i % 2 == 0) begin
          bit [63:0] phys = env.tables[1].map_buffer(buffer, 1500, 1, 0);
          for (int b = 0; b < 1500; b++) env.host.write8(phys + b, 8'(b * 5 + i));
        end
        env.write_descriptor(1, tx_base, i, buffer, 1500);
      end
      env.wait_cycles(2000);

      // Every read of VF 1 held once its descriptors are in
      env.ring_tail(tx_pair, 1, frames);
      start = env.vif.cycle;
      while (env.vif.cycle < start + 20000) begin
        bit read_seen = 0;
        bit read_pending = 0;
        foreach (env.monitor.read_log[i])
          if (env.monitor.read_log[i].first_byte() >= ring_phys &&
              env.monitor.read_log[i].first_byte() < ring_phys + 256)
            read_seen = 1;
        foreach (env.responder.pending[tag])
          if (env.responder.pending[tag].request.first_byte() >= ring_phys &&
              env.responder.pending[tag].request.first_byte() < ring_phys + 256)
            read_pending = 1;
        if (read_seen && !read_pending) break;
        env.wait_cycles(1);
      end
      env.responder.hold_function[1] = 1;
      for (int i = 0; i < 20000 && env.responder.held_count() == 0; i += 4) env.wait_cycles(4);
      env.wait_cycles(300);
      $display("flr_walk_held: %0d reads of VF 1 held at its FLR, cycle %0d",
               env.responder.held_count(), env.vif.cycle);
      hep_check::ok(env.responder.held_count() > 0, "no read of VF 1 held before its FLR");
      hep_check::equal(env.mac_tx[0].received.size(), 0, "frames of VF 1 sent before its FLR");

      // FLR: the model's frames and fault records of the ring are withdrawn
      ring = env.model.tx_ring[tx_pair];
      foreach (ring.used[index])
        if (ring.used[index].fault != null) env.model.withdraw_fault(ring.used[index].fault);
      env.vf_flr(1);
      env.monitor.silent_from[1] = env.vif.cycle + QUIESCE_BOUND;
      env.model.abort_used(ring, 1);
      for (int i = 0; i < 30; i++)
        void'(env.send_frame(0, hep_frame::udp4(200 + 8 * i, 20, $urandom, $urandom, 5, 6)));
      env.wait_cycles(1500);
      env.responder.release_holds();
      while (env.responder.pending_for(1) > 0 || env.rc.queued_completions() > 0) env.wait_cycles(1);
      last_read = env.rc.completion_done.exists(1) ? env.rc.completion_done[1] : env.vif.cycle;
      flr_wait(1, last_read, "flr_walk_held");

      env.wait_quiet(40000);
      env.check_all();
      env.mmio_read(0, 20'h30018, value);
      $display("flr_walk_held: FQ_TAIL %0d after the FLR", value[11:0]);
      expect_ring_reset(tx_pair, 1, "TX ring of VF 1 after its FLR");
      hep_check::equal(env.mac_tx[0].received.size() + env.mac_tx[1].received.size(), 0,
                       "frames of VF 1 sent after its FLR");
    endtask

    // =========================================================================
    // reset_start_edge
    // =========================================================================

    function hep_tlp start_read(int f);
      int tag = env.rc.allocate_tag();
      return hep_tlp::mem_read(env.bar_address(f, 20'h0), 8, env.rc.requester_id, 8'(tag));
    endfunction

    // The FLR write of function f in cycle W and seven requests to f in W + 1
    // to W + 7: memory reads, configuration reads and, in W + 2, a write of
    // the command register. Requests up to W + 3 are served as before the
    // reset and later ones as in reset.
    task start_train(int f, string what);
      hep_tlp train[$];
      bit [2:0] status[$];
      bit [31:0] data[$];
      bit on_time = 0;
      int attempts = 0;
      string statuses = "";

      while (!on_time && attempts < 4) begin
        train.delete();
        train.push_back(end_cfg_write(f, 12'h048, 32'h0000_8000, 4'b0010));
        for (int i = 1; i < 8; i++)
          case (i % 3)
            1:       train.push_back(start_read(f));
            2:       train.push_back((i == 2) ? end_cfg_write(f, 12'h004, (f == 0) ? 32'h0000_0106 : 32'h0000_0006, 4'h3)
                                              : end_cfg_read(f, 12'h000));
            default: train.push_back(end_cfg_read(f, 12'h000));
          endcase
        while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
        end_send_train(train, env.vif.cycle + 4, on_time);
        train_statuses(train, status, data);
        attempts++;
        if (!on_time) begin
          $display("reset_start_edge: %s train missed its cycles at attempt %0d", what, attempts);
          break;
        end
      end
      if (!hep_check::ok(on_time, {what, ": train never placed"})) return;
      env.model.config_write(f, 12'h048, 32'h0000_8000, 4'b0010, env.bus, train[0].arrival);
      hep_check::equal(status[0], STATUS_SC, {what, ": FLR write"});
      for (int i = 1; i < 8; i++) begin
        bit memory = train[i].is_mem_read();
        bit [2:0] expected = (i < 4) ? STATUS_SC : (memory ? STATUS_UR : STATUS_CRS);
        statuses = {statuses, $sformatf(" %0d", status[i])};
        hep_check::equal(status[i], expected,
                         $sformatf("%s: %s arriving %0d cycles after the FLR write", what,
                                   train[i].name(), train[i].arrival - train[0].arrival));
        if (i < 4 && status[i] == STATUS_SC && memory)
          hep_check::equal(data[i], (f == 0) ? 32'h4845_5001 : 32'(f),
                           {what, ": HEP_ID or VF_ID read before the reset takes effect"});
        if (i < 4 && status[i] == STATUS_SC && train[i].fmt_type == FT_CFGRD0)
          hep_check::equal(data[i], (f == 0) ? 32'h0100_ABCD : 32'hFFFF_FFFF,
                           {what, ": IDs read before the reset takes effect"});
      end
      $display("reset_start_edge: %s, statuses W+1 to W+7:%s", what, statuses);
    endtask

    // Requests in the cycles after a VF FLR write and a PF FLR write
    task reset_start_edge();
      longint unsigned ready_cycle;
      bit ready;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.wait_cycles(2000);

      // VF FLR: the command write in W + 2 is cleared by the reset
      start_train(1, "VF FLR");
      env.wait_vf_ready(1, 20000, ready_cycle, ready);
      hep_check::ok(ready, "VF 1 never left its reset");
      env.cfg_expect(1, 12'h004, 0, 32'h0000_0006, "VF command after a write in W + 2 of its FLR");
      env.cfg_expect(1, 12'h000, 32'hFFFF_FFFF, '1, "VF 1 IDs after its reset");

      // PF FLR: the PF's BAR reads 0 once the reset is over
      start_train(0, "PF FLR");
      env.cfg_expect(0, 12'h010, 32'h0000_0004, '1, "PF BAR0 after its FLR");
      env.cfg_expect(0, 12'h004, 0, 32'h0000_0006, "PF command after a write in W + 2 of its FLR");
      env.cfg_expect(0, 12'h158, 0, 32'h0000_0001, "VF Enable after the PF FLR");
      env.wait_cycles(env.completion_timeout + 2048);
      env.model.reset_all();
      env.enumerate(2);
      env.enable_function(0);
      expect_register(0, 20'h00000, 64'h4845_5001, 64'hFFFF_FFFF, "HEP_ID after the PF FLR");
      env.check_all();

      // Hot reset sampled in cycle H, with PF reads arriving in H - 5 to H + 2
      begin
        hep_tlp train[$];
        bit [2:0] status[$];
        bit [31:0] data[$];
        longint unsigned first;
        longint unsigned pulse = 0;
        bit on_time;
        string statuses = "";
        for (int i = 0; i < 8; i++) train.push_back(start_read(0));
        while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
        env.wait_cycles(100);
        first = env.vif.cycle + 4;
        fork
          begin
            while (env.vif.cycle < first + 5) @(negedge env.vif.clk);
            env.vif.pcie_hot_reset = 1;
            pulse = env.vif.cycle;
            @(negedge env.vif.clk);
            env.vif.pcie_hot_reset = 0;
          end
        join_none
        end_send_train(train, first, on_time);
        while (pulse == 0) env.wait_cycles(1);
        if (!hep_check::ok(on_time && pulse == first + 5, "hot reset train not placed")) return;
        env.model.reset_all();
        env.model.reset_window_all(pulse - 3, 0);
        train_statuses(train, status, data);
        foreach (train[i]) begin
          longint signed offset = longint'(train[i].arrival) - longint'(pulse);
          bit [2:0] expected = (offset <= -4) ? STATUS_SC : STATUS_UR;
          statuses = {statuses, $sformatf(" %0d", status[i])};
          hep_check::equal(status[i], expected,
                           $sformatf("PF read arriving %0d cycles from the hot reset sample", offset));
          if (status[i] == STATUS_SC)
            hep_check::equal(data[i], 32'h4845_5001, "HEP_ID read before the hot reset takes effect");
        end
        $display("reset_start_edge: hot reset, statuses H-5 to H+2:%s", statuses);
        env.wait_cycles(6000);
      end
    endtask

    // =========================================================================
    // flow_lookup_moves
    // =========================================================================

    // Frames of resident keys on both ports, one every 40 cycles a port
    task moves_traffic(const ref flow_key_t resident[$]);
      int sent = 0;
      while (!background_stop) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          flow_key_t key = resident[$urandom_range(resident.size() - 1)];
          if (env.mac_rx[p].queue.size() >= 2) continue;
          void'(env.send_frame(p, hep_frame::udp4(60 + $urandom_range(140), 12'd10,
                                                  key.src_addr[31:0], key.dst_addr[31:0],
                                                  key.src_port, key.dst_port)));
          sent++;
        end
        env.wait_cycles(8);
      end
      $display("flow_lookup_moves: %0d frames of resident keys sent", sent);
    endtask

    // Keys of VF 1 that forward are looked up on both ports while the table
    // is loaded to 80% with keys of VF 2 and some of those are deleted again,
    // so that inserts move resident entries between their buckets. A key
    // present throughout must always be found.
    task flow_lookup_moves();
      flow_key_t resident[$];
      flow_key_t fillers[$];
      int target = FLOW_ENTRIES * 80 / 100;
      int inserts = 0;
      longint unsigned start;

      bring_up(4);
      env.enable_function(1);
      env.enable_function(2);
      env.instance_map(0, 10, 1);
      env.instance_map(1, 10, 1);
      env.default_action(1, ACT_DROP);
      for (int k = 0; k < 48; k++) begin
        flow_key_t key = udp_key(1, $urandom, $urandom, 16'($urandom), 16'($urandom));
        resident.push_back(key);
        random_flow_command(0, key, ACT_FORWARD, 0, FLOW_OP_INSERT, $sformatf("%h", key));
        if (k % FLOW_RESULT_DEPTH == FLOW_RESULT_DEPTH - 1) begin
          env.wait_cycles(64);
          random_flow_results(0, FLOW_RESULT_DEPTH);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.mac_rx[p].pace = MAC_PACE_GAP;
        env.mac_rx[p].gap_cycles = 32;
      end

      background_stop = 0;
      fork
        moves_traffic(resident);
      join_none

      // Load to 80% with keys of VF 2, then delete a tenth of them
      start = env.vif.cycle;
      while (env.model.flow_action.size() < target && inserts < 20000 && hep_check::errors == 0) begin
        for (int i = 0; i < FLOW_RESULT_DEPTH; i++) begin
          flow_key_t key = random_key(2);
          fillers.push_back(key);
          random_flow_command(0, key, ACT_DROP, 0, FLOW_OP_INSERT, $sformatf("%h", key));
        end
        inserts += FLOW_RESULT_DEPTH;
        env.wait_cycles(64);
        random_flow_results(0, FLOW_RESULT_DEPTH);
      end
      $display("flow_lookup_moves: %0d entries after %0d inserts in %0d cycles, %0d table full",
               env.model.flow_action.size(), inserts, env.vif.cycle - start, rand_full_results);
      hep_check::ok(env.model.flow_action.size() >= target, "flow table not loaded to 80%");
      for (int k = 0; k + FLOW_RESULT_DEPTH <= fillers.size() / 10; k += FLOW_RESULT_DEPTH) begin
        for (int i = k; i < k + FLOW_RESULT_DEPTH; i++)
          random_flow_command(0, fillers[i], ACT_DROP, 0, FLOW_OP_DELETE, $sformatf("%h", fillers[i]));
        env.wait_cycles(64);
        random_flow_results(0, FLOW_RESULT_DEPTH);
      end

      background_stop = 1;
      env.wait_mac_idle(1000);
      env.wait_quiet(60000);
      env.check_all();
      begin
        longint unsigned values[NUM_COUNTERS];
        bit done;
        env.snapshot(1, values, done);
        $display("flow_lookup_moves: row 1 forwarded %0d, flow drops %0d", values[CNT_RX_FORWARDED],
                 values[CNT_DROP_FLOW]);
        hep_check::equal(values[CNT_DROP_FLOW], 0, "frames of resident keys dropped by the default action");
      end
    endtask

    // =========================================================================
    // acl_commit_torn
    // =========================================================================

    // Rule 0 is committed again and again, alternating between a match on the
    // destination port 1234h and one on destination port 5678h with source
    // port 7, while frames whose key would match only a rule torn between the
    // two stream in at line rate. None may be forwarded. A frame of the rule
    // in force is forwarded between the commits.
    task acl_commit_torn();
      bit [15:0] torn_destination[5] = '{16'h1278, 16'h5634, 16'h1278, 16'h5634, 16'h5678};
      bit [15:0] torn_source[5] = '{16'd7, 16'd7, 16'd9, 16'd9, 16'd9};
      int commits = 16;
      longint unsigned sent_before;

      bring_up(2);
      env.enable_function(1);
      env.instance_map(0, 10, 1);
      env.default_action(1, ACT_DROP);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      sent_before = env.mac_rx[0].frames_sent;

      background_stop = 0;
      fork
        while (!background_stop) begin
          int t = $urandom_range(4);
          if (env.mac_rx[0].queue.size() < 2)
            void'(env.send_frame(0, hep_frame::udp4(60, 12'd10, $urandom, $urandom, torn_source[t],
                                                    torn_destination[t])));
          env.wait_cycles(1);
        end
      join_none

      for (int c = 0; c < commits; c++) begin
        bit [63:0] value[5];
        bit [63:0] mask[5];
        bit second = c % 2;
        foreach (value[i]) begin
          value[i] = 0;
          mask[i] = 0;
        end
        value[0] = 64'h1 | (64'(second ? 16'h5678 : 16'h1234) << 48) | (second ? 64'd7 << 32 : 64'd0);
        mask[0] = 64'h7F | (64'hFFFF << 48) | (second ? 64'hFFFF << 32 : 64'd0);
        env.acl_commit(0, value, mask, ACT_FORWARD);
        env.wait_cycles(1000);
        void'(env.send_frame(0, hep_frame::udp4(100, 12'd10, $urandom, $urandom, second ? 16'd7 : 16'd3,
                                                second ? 16'h5678 : 16'h1234)));
        env.wait_cycles(500);
      end
      background_stop = 1;
      env.wait_mac_idle(1000);
      env.wait_quiet(60000);
      env.check_all();
      $display("acl_commit_torn: %0d frames across %0d commits, %0d frames forwarded",
               env.mac_rx[0].frames_sent - sent_before, commits, env.mac_tx[1].received.size());
      hep_check::equal(env.mac_tx[1].received.size(), commits, "frames forwarded by rule 0");
    endtask
