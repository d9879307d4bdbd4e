// =============================================================================
// hep_top_tests_rate.sv : RX isolation and TX frame buffer rate tests
// =============================================================================

    task run_rate(string name, output bit known);
      known = 1;
      case (name)
        "rx_isolation_slow":   rx_isolation_slow();
        "tx_lost_completion":  tx_lost_completion();
        default:               known = 0;
      endcase
    endtask

    // =========================================================================
    // rx_isolation_slow
    // =========================================================================

    // Port 0 at line rate with 256-byte frames spread over VFs 1 to 12, one
    // ring of 4,096 slots each, posted in full before the traffic with 16
    // buffers to a page, so that 15 of 16 buffer-page uses hit the IOTLB, and
    // the caps that the specification gives for twelve active VFs. The same
    // frames are offered twice: with every read at 1 us, then with the walks
    // and descriptor reads of VFs 1 to 4 at 10 us. VFs 5 to 12 must deliver
    // within 1% of the first pass in the second.
    localparam int ISOLATION_VFS      = 12;
    localparam int ISOLATION_SLOW_VFS = 4;
    localparam int ISOLATION_FAST     = 450;
    localparam int ISOLATION_SLOW     = 4500;
    localparam int ISOLATION_QUIET    = 3000;

    task rx_isolation_slow();
      int frames = 2400;
      int pb_cap = 16;
      int context_cap = 8;
      int wait_cap = 2;
      int vlans[$];
      longint unsigned start_state;
      int delivered[2][2];
      int overflowed[2][2];
      int other[2][2];
      real offered[2];

      void'($value$plusargs("FRAMES=%d", frames));
      void'($value$plusargs("PB_CAP=%d", pb_cap));
      void'($value$plusargs("RX_CTX_CAP=%d", context_cap));
      void'($value$plusargs("RX_WAIT_CAP=%d", wait_cap));
      stimulus_state ^= 64'($urandom);
      start_state = stimulus_state;

      bring_up(ISOLATION_VFS);
      env.fault_queue_setup();
      env.responder.latency = ISOLATION_FAST;
      env.responder.jitter = 40;
      env.settle_quiet = ISOLATION_QUIET;
      for (int f = 1; f <= ISOLATION_VFS; f++) begin
        vf_up(f);
        env.instance_map(0, 100 + f, f);
        env.default_action(f, ACT_DELIVER, 0);
        env.mmio_write(0, 20'hA0000 + 20'(8 * f), pb_cap);
        env.mmio_write(0, 20'h94000 + 20'(8 * f), context_cap);
        env.mmio_write(0, 20'h94400 + 20'(8 * f), wait_cap);
        isolation_ring(f);
        vlans.push_back(100 + f);
      end
      env.flush_writes();
      env.wait_cycles(4000);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      $display("rx_isolation_slow: %0d frames of 256 bytes a pass over %0d VFs, PB_CAP %0d, RX_CTX_CAP %0d, RX_WAIT_CAP %0d",
               frames, ISOLATION_VFS, pb_cap, context_cap, wait_cap);

      for (int pass = 0; pass < 2; pass++) begin
        hep_frame sent[$];
        if (pass == 1) begin
          for (int f = 1; f <= ISOLATION_SLOW_VFS; f++) begin
            hep_ring_model ring = env.model.rx_ring[2 * f];
            foreach (env.tables[f].table_pages[t])
              env.responder.slow_range(env.tables[f].table_pages[t], 4096, ISOLATION_SLOW);
            for (int index = 0; index < ring.size(); index += 256)
              env.responder.slow_range(env.board.ring_slot_phys(f, ring, index), 4096, ISOLATION_SLOW);
          end
        end
        stimulus_state = start_state;
        feed(0, frames, 252, 252, vlans, sent);
        env.wait_quiet(400000);
        env.settle_rx();
        env.check_all();
        offered[pass] = wire_gbps(sent, 0, sent.size() - 1);

        for (int g = 0; g < 2; g++) begin
          delivered[pass][g] = 0;
          overflowed[pass][g] = 0;
          other[pass][g] = 0;
        end
        foreach (env.model.outcomes[i]) begin
          hep_outcome outcome = env.model.outcomes[i];
          int group = (outcome.func >= 1 && outcome.func <= ISOLATION_SLOW_VFS) ? 0 : 1;
          if (!outcome.rx) continue;
          if (outcome.kind == OUT_DELIVER) delivered[pass][group]++;
          else if (outcome.counter == CNT_DROP_OVERFLOW) overflowed[pass][group]++;
          else other[pass][group]++;
        end
        $display("rx_isolation_slow: pass %0d, %s: offered %0.2f Gb/s, VFs 1 to 4 delivered %0d, %0d under RX overflow, %0d other; VFs 5 to 12 delivered %0d, %0d under RX overflow, %0d other",
                 pass, (pass == 0) ? "every read at 1 us" : "walks and descriptor reads of VFs 1 to 4 at 10 us",
                 offered[pass], delivered[pass][0], overflowed[pass][0], other[pass][0],
                 delivered[pass][1], overflowed[pass][1], other[pass][1]);
        env.model.forget_history();
        env.responder.clear_slow();
      end

      target("rx_isolation_slow", 100.0 * real'(delivered[1][1]) / real'(delivered[0][1]), "%",
             99.0, real'(delivered[1][1]) >= 0.99 * real'(delivered[0][1]) && delivered[0][1] > 0);
    endtask

    // Pair 2f, 4,096 slots with 4,095 posted, 256-byte buffers 16 to a page
    task isolation_ring(int f);
      int pair = 2 * f;
      bit [63:0] base = env.ring_memory(f, pair_ring_iova(pair, 0), 12);
      bit [63:0] buffers = pair_buffer_iova(pair, 0);
      env.queue_assign(pair, f, 0);
      env.ring_setup(pair, 0, base, 12, 1, 0);
      void'(env.tables[f].map_buffer(buffers, 4095 * 256));
      for (int i = 0; i < 4095; i++) env.write_descriptor(f, base, i, buffers + 64'(i) * 256, 256);
      env.ring_tail(pair, 0, 4095);
    endtask

    // =========================================================================
    // tx_lost_completion
    // =========================================================================

    // Four rings of two VFs send 1,500-byte frames on port 0, the MAC taking
    // beats at line rate. After 300 frames, one read of a frame of the first
    // ring gets no completion, so the frame waits for the completion timeout
    // and then completes with a read error. The other rings must keep the
    // port at line rate meanwhile, and later frames of the first ring follow.
    localparam int LOST_TIMEOUT = 9000;
    localparam int LOST_WARM    = 300;
    localparam int LOST_BEFORE  = 5000;
    localparam int LOST_SETTLE  = 1000;

    task tx_lost_completion();
      hep_driven_ring rings[$];
      hep_driven_ring lost;
      longint unsigned drops[NUM_COUNTERS];
      bit [63:0] buffer;
      bit [63:0] phys;
      bit [63:0] slot;
      int index;
      longint unsigned read_cycle = 0;
      longint unsigned failed_cycle = 0;
      longint unsigned start;
      int frames;
      int frames_before;
      int scanned = 0;
      real gbps;
      real gbps_before;

      bring_up(2);
      env.fault_queue_setup();
      env.mmio_write(0, 20'h90000, LOST_TIMEOUT);
      env.model.tx_read_faults = 1;
      for (int p = 0; p < NUM_PORTS; p++) env.mac_tx[p].line_rate = 1;
      driver = new(env);
      driver.tx_length_min = 1500;
      driver.tx_length_max = 1500;
      for (int f = 1; f <= 2; f++) begin
        vf_up(f);
        for (int l = 0; l < 2; l++) begin
          hep_driven_ring ring;
          load_ring(f, l, 1, 7, 16, 1500, 4096, 0, ring);
          rings.push_back(ring);
        end
      end

      foreach (rings[r]) driver.fill(rings[r]);
      fork
        driver.run();
      join_none

      // After warm-up the lost read is set on the buffer that the first ring
      // posts next, before its doorbell, so that the model sees it too
      lost = rings[0];
      start = env.vif.cycle;
      while ((env.mac_tx[0].received.size() < LOST_WARM || lost.due.size() == 0) &&
             env.vif.cycle < start + 100 * LOST_WARM)
        env.wait_cycles(1);
      if (!hep_check::ok(lost.due.size() > 0, "no buffer of the first ring waits to be posted again"))
        return;
      buffer = lost.due_buffer[0];
      index = lost.tail;
      phys = driver.buffer_phys(lost.func, buffer);
      slot = lost.slot_phys[index];
      env.host.inject(phys + 512, 64, INJECT_NO_COMPLETION, 1);
      scanned = env.monitor.read_log.size();
      start = env.vif.cycle;
      while (lost.tail == index && env.vif.cycle < start + LOST_TIMEOUT) env.wait_cycles(1);
      if (!hep_check::ok(lost.slot_buffer[index] == buffer,
                         $sformatf("the first ring posted slot %0d with another buffer than %h", index, buffer)))
        return;

      start = env.vif.cycle;
      while (failed_cycle == 0 && env.vif.cycle < start + 20 * LOST_TIMEOUT) begin
        env.wait_cycles(1);
        for (; scanned < env.monitor.read_log.size(); scanned++) begin
          hep_tlp read = env.monitor.read_log[scanned];
          if (read.first_byte() <= phys + 512 && read.first_byte() + read.request_bytes() > phys + 512)
            read_cycle = read.cycle;
        end
        if (env.host.read8(slot + 11)[0]) failed_cycle = env.vif.cycle;
      end
      hep_check::ok(read_cycle > 0, "the read without completion was never issued");
      hep_check::ok(failed_cycle > 0, "the frame without completion was never written back");
      hep_check::equal(env.host.read8(slot + 10), DESC_ST_READ_ERROR, "status of the frame without completion");
      hep_check::ok(failed_cycle >= read_cycle + LOST_TIMEOUT,
                    $sformatf("frame without completion written back %0d cycles after its read, before the timeout of %0d",
                              failed_cycle - read_cycle, LOST_TIMEOUT));

      gbps = port_wire_gbps(0, read_cycle + LOST_SETTLE, failed_cycle, frames);
      gbps_before = port_wire_gbps(0, read_cycle - LOST_BEFORE, read_cycle, frames_before);
      load_drain(200000);
      load_checks(2, drops);
      $display("tx_lost_completion: read at cycle %0d without completion, frame written back at cycle %0d (%0d cycles, timeout %0d)",
               read_cycle, failed_cycle, failed_cycle - read_cycle, LOST_TIMEOUT);
      $display("tx_lost_completion: port 0 sent %0d frames at %0.2f Gb/s with 20 bytes a frame in the %0d cycles before the read and %0d frames at %0.2f Gb/s from %0d cycles after it until the writeback",
               frames_before, gbps_before, LOST_BEFORE, frames, gbps, LOST_SETTLE);
      target("tx_lost_completion", gbps, "Gb/s", 100.0, gbps >= 99.0);
    endtask

    // Wire rate of the frames of port that end in [from, to), with 20 bytes a frame
    function real port_wire_gbps(int port, longint unsigned from, longint unsigned to, output int frames);
      longint unsigned bytes = 0;
      frames = 0;
      foreach (env.mac_tx[port].received[i]) begin
        hep_frame frame = env.mac_tx[port].received[i];
        if (frame.done_cycle >= from && frame.done_cycle < to) begin
          bytes += frame.length() + WIRE_GAP_BYTES;
          frames++;
        end
      end
      return (to > from) ? real'(bytes) * 8.0 * 0.45 / real'(to - from) : 0.0;
    endfunction
