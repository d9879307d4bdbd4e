// =============================================================================
// hep_top_tests_load.sv : full-load rate, reset and moderation tests
// =============================================================================

    // 12.5 GB/s at 450 MHz, in bytes a cycle
    localparam real LINE_BYTES_PER_CYCLE = 12.5e9 / 450.0e6;

    // Test bounds, not design limits: how far an event may sit from its
    // writeback on the link, and a message's link delay after egress
    localparam int EVENT_SLACK   = 64;
    localparam int MESSAGE_SLACK = 16 + 64;

    hep_host_driver  driver;
    longint unsigned stimulus_state = 64'h2545_F491_4F6C_DD1D;
    int              model_lost = 0;
    bit              feed_stop = 0;
    hep_outcome      fed[$];

    task run_load(string name, output bit known);
      known = 1;
      case (name)
        "rx_line_rate":        rx_line_rate();
        "tx_line_rate":        tx_line_rate();
        "mac_tx_no_gap":       mac_tx_no_gap();
        "tx_read_remap":       tx_read_remap();
        "vf_flr_load":         vf_flr_load();
        "vf_flr_repeat":       vf_flr_repeat();
        "pf_flr_repeat":       pf_flr_repeat();
        "tx_port_holdoff":     tx_port_holdoff();
        "vf_hold_isolation":   vf_hold_isolation();
        "tx_ring_mix":         tx_ring_mix();
        "msix_mod_rate":       msix_mod_rate();
        "rx_one_ring_sustained": rx_one_ring_sustained();
        "msix_mod_lone":       msix_mod_lone();
        "msix_mod_threshold":  msix_mod_threshold();
        "msix_mod_mask":       msix_mod_mask();
        "msix_mod_flr":        msix_mod_flr();
        default:               known = 0;
      endcase
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    // Stimulus comes from its own generator, so that two phases of one test
    // can offer the same frames whatever the other threads draw
    function bit [31:0] stimulus();
      stimulus_state = stimulus_state * 64'd6364136223846793005 + 64'd1442695040888963407;
      return stimulus_state[63:32];
    endfunction

    function int stimulus_range(int low, int high);
      return low + int'(stimulus() % (high - low + 1));
    endfunction

    // A missed target fails the test
    function void target(string name, real value, string unit, real goal, bit met);
      $display("measure: %s %0.2f %s target %0.2f", name, value, unit, goal);
      hep_check::ok(met, $sformatf("target missed: %s %0.2f %s against %0.2f", name, value,
                                   unit, goal));
    endfunction

    function bit [63:0] pair_ring_iova(int pair, bit tx);
      return 64'h0000_0000_4000_0000 + 64'(pair) * 64'h1_0000 + (tx ? 64'h8000 : 64'h0);
    endfunction

    // Regions of 293 pages, so that rings start at different IOTLB sets
    function bit [63:0] pair_buffer_iova(int pair, bit tx);
      return 64'h0000_0001_0000_0000 + 64'(pair) * 64'h12_5000 + (tx ? 64'h8_0000 : 64'h0);
    endfunction

    // VFs first to first + count - 1 deliver port 0 frames of VLAN 100 + f to
    // local queue 0, or to local queue 1 when the UDP source port is odd
    task load_vfs(int first, int count, bit second_queue);
      for (int f = first; f < first + count; f++) begin
        vf_up(f);
        env.instance_map(0, 100 + f, f);
        env.default_action(f, ACT_DELIVER, 0);
      end
      if (second_queue) begin
        bit [63:0] value[5];
        bit [63:0] mask[5];
        foreach (value[i]) begin
          value[i] = 0;
          mask[i] = 0;
        end
        // Functions 0 to 15 only, so the forwarding VF 16 keeps queue 0
        value[0] = 64'h1 << 32;
        mask[0] = (64'h1 << 32) | 64'h70;
        env.acl_commit(0, value, mask, ACT_DELIVER, 1);
      end
    endtask

    // Pair 2f + l serves local queue l of VF f
    task load_ring(int f, int local_queue, bit tx, int size_log, int window, int buffer_bytes,
                   int stride, int fresh_per_mille, output hep_driven_ring ring);
      int pair = 2 * f + local_queue;
      ring = driver.add_ring(pair, tx, f, pair_ring_iova(pair, tx), size_log, window,
                             pair_buffer_iova(pair, tx), buffer_bytes, stride, fresh_per_mille);
      if (!env.model.qmap_valid[pair]) env.queue_assign(pair, f, local_queue);
      env.ring_setup(pair, tx, ring.base, size_log, 1, 1);
    endtask

    // Keeps the MAC queue of port a few frames deep and tells the driver
    task feed(int port, int count, int length_min, int length_max, int vlans[$],
              ref hep_frame sent[$]);
      for (int i = 0; i < count && !feed_stop; i++) begin
        int length = stimulus_range(length_min, length_max);
        int vlan = vlans[stimulus_range(0, vlans.size() - 1)];
        hep_frame frame = hep_frame::udp4(length, 12'(vlan), stimulus(), stimulus(),
                                          16'(stimulus()), 16'd2000);
        hep_outcome outcome;
        while (env.mac_rx[port].queue.size() >= 3) env.wait_cycles(1);
        outcome = env.send_frame(port, frame);
        if (port == 0 && outcome.kind != OUT_DELIVER && outcome.kind != OUT_FORWARD) begin
          model_lost++;
          if (model_lost <= 5)
            $display("model drops %s under %s at cycle %0d", frame.describe(),
                     outcome.counter.name(), env.vif.cycle);
          if (model_lost == 1 && driver != null)
            foreach (driver.rings[r])
              $display("  pair %0d tx %0d: posted %0d, waiting %0d, written back %0d, due %0d, doorbells %0d",
                       driver.rings[r].pair, driver.rings[r].tx, driver.rings[r].posted,
                       driver.rings[r].waiting.size(), driver.rings[r].written_back,
                       driver.rings[r].due.size(), driver.rings[r].doorbells);
        end
        if (driver != null) driver.expect_outcome(outcome);
        fed.push_back(outcome);
        sent.push_back(frame);
      end
    endtask

    // Wire rate in Gb/s of frames first to last - 1, from start to start
    function real wire_gbps(const ref hep_frame sent[$], input int first, input int last);
      longint unsigned bytes = 0;
      for (int i = first; i < last; i++) bytes += sent[i].length() + 24;
      return real'(bytes) * 8.0 * 0.45 / real'(sent[last].sof_cycle - sent[first].sof_cycle);
    endfunction

    // Counter rows 0 to last against the model, with the drops of every row summed
    task rows_check(int last, output longint unsigned drops[NUM_COUNTERS]);
      foreach (drops[c]) drops[c] = 0;
      for (int f = 0; f <= last; f++) begin
        longint unsigned values[NUM_COUNTERS];
        bit done;
        env.snapshot(f, values, done);
        if (!done) return;
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          hep_check::equal(values[c], env.model.counters[f][c],
                           $sformatf("counter %0d %s of row %0d", c, counter_e'(c), f));
          if (c >= CNT_DROP_MALFORMED && c <= CNT_DROP_VF_DISABLED) drops[c] += values[c];
        end
      end
    endtask

    function string drop_text(longint unsigned drops[NUM_COUNTERS]);
      string text = "";
      // The cast goes through a variable, because Verilator takes no method call on a cast
      for (int c = CNT_DROP_MALFORMED; c <= CNT_DROP_VF_DISABLED; c++) begin
        counter_e counter = counter_e'(c);
        if (drops[c] > 0) text = {text, $sformatf(" %s %0d", counter.name(), drops[c])};
      end
      return (text == "") ? " none" : text;
    endfunction

    // Waits for the MACs, every expected RX frame and TX writeback, then stops the driver
    task load_drain(int timeout);
      longint unsigned start = env.vif.cycle;
      while ((env.mac_rx[0].busy() || env.mac_rx[1].busy()) && env.vif.cycle < start + timeout)
        env.wait_cycles(16);
      driver.refill = 0;
      while ((driver.waiting_frames() > 0 || driver.tx_posted() > 0 ||
              !env.board.ports_complete()) && env.vif.cycle < start + timeout)
        env.wait_cycles(16);
      hep_check::ok(env.vif.cycle < start + timeout,
                    $sformatf("%0d RX frames and %0d TX descriptors still outstanding after %0d cycles",
                              driver.waiting_frames(), driver.tx_posted(), timeout));
      env.wait_cycles(1000);
      driver.stopped = 1;
      env.wait_cycles(8);
    endtask

    task load_checks(int last_row, output longint unsigned drops[NUM_COUNTERS]);
      env.board.check_ports();
      env.board.check_rings();
      void'(env.board.check_messages());
      env.board.check_faults();
      driver.check_messages_follow();
      rows_check(last_row, drops);
    endtask

    function int ring_frames(hep_driven_ring rings[$]);
      int total = 0;
      foreach (rings[r]) total += rings[r].frames_ok;
      return total;
    endfunction

    function longint unsigned ring_bytes(hep_driven_ring rings[$]);
      longint unsigned total = 0;
      foreach (rings[r]) total += rings[r].frame_bytes;
      return total;
    endfunction

    // Bytes of host frames that left port in [from, to), by end of frame
    function longint unsigned port_bytes(int port, longint unsigned from, longint unsigned to);
      longint unsigned total = 0;
      foreach (env.mac_tx[port].received[i])
        if (env.mac_tx[port].received[i].done_cycle >= from &&
            env.mac_tx[port].received[i].done_cycle < to)
          total += env.mac_tx[port].received[i].length();
      return total;
    endfunction

    // Forwarding by VF f of port 1 frames of VLAN 300 to port 0
    task forward_vf(int f);
      env.enable_function(f);
      env.instance_map(1, 300, f);
      env.default_action(f, ACT_FORWARD);
    endtask

    // =========================================================================
    // rx_line_rate
    // =========================================================================

    // Port 0 at line rate into 16 rings of 8 VFs, port 1 forwarding at line
    // rate to port 0, and the host reposting buffers as it reads writebacks.
    // Recycled buffers keep their pages warm and fresh ones bring cold pages,
    // about one page use in twenty.
    task rx_line_rate();
      int frames = 5000;
      int warm = 500;
      bit mix = 0;
      int vlans[$];
      int forward_vlans[$] = '{300};
      hep_frame sent[$];
      hep_frame forwarded[$];
      hep_driven_ring rings[$];
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned walks;
      longint unsigned uses;
      longint unsigned cold = 0;
      longint unsigned delivered_bytes = 0;
      real offered_gbps;
      real delivered_mpps;
      real delivered_gbps;
      real cycles;
      int length_min;
      int length_max;

      void'($value$plusargs("FRAMES=%d", frames));
      void'($value$plusargs("RX_MIX=%d", mix));
      stimulus_state ^= 64'($urandom);
      length_min = 252;
      length_max = mix ? 9212 : 252;

      bring_up(16);
      env.fault_queue_setup();
      load_vfs(1, 8, 1);
      forward_vf(16);
      driver = new(env);
      for (int f = 1; f <= 8; f++) begin
        vlans.push_back(100 + f);
        for (int l = 0; l < 2; l++) begin
          hep_driven_ring ring;
          if (mix) load_ring(f, l, 0, 6, 8, 9216, 9216, 20, ring);
          else load_ring(f, l, 0, 7, 40, 256, 256, 800, ring);
          rings.push_back(ring);
        end
      end
      foreach (rings[r]) driver.fill(rings[r]);
      env.wait_cycles(4000);

      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      fork
        driver.run();
      join_none
      fork
        feed(0, warm + frames, length_min, length_max, vlans, sent);
        begin
          feed_stop = 0;
          while (env.mac_rx[0].queue.size() == 0 && sent.size() == 0) env.wait_cycles(1);
          while (sent.size() < warm + frames) begin
            hep_frame one[$];
            feed(1, 1, mix ? 1000 : 60, 1500, forward_vlans, one);
            forwarded.push_back(one[0]);
          end
        end
      join
      load_drain(200000);
      load_checks(16, drops);

      // Figures over the frames after warm-up
      cycles = real'(sent[warm + frames - 1].sof_cycle - sent[warm].sof_cycle);
      offered_gbps = wire_gbps(sent, warm, warm + frames - 1);
      for (int i = warm; i < warm + frames - 1; i++) delivered_bytes += sent[i].length();
      delivered_mpps = real'(frames - 1) * 450.0 / cycles;
      delivered_gbps = real'(delivered_bytes) * 8.0 * 0.45 / cycles;
      driver.hit_ratio(walks, uses);
      foreach (rings[r]) cold += rings[r].cold_pages;
      $display("rx_line_rate: %0d frames of %0d to %0d bytes into %0d rings of 8 VFs, %0d frames forwarded on port 1 (%0.1f Gb/s)",
               frames, length_min + 4, length_max + 4, rings.size(), forwarded.size(),
               wire_gbps(forwarded, 0, forwarded.size() - 1));
      $display("rx_line_rate: offered %0.2f Gb/s on the wire, delivered %0.2f Mpps and %0.2f Gb/s of frame data",
               offered_gbps, delivered_mpps, delivered_gbps);
      $display("rx_line_rate: drops by reason:%s; frames the model did not deliver %0d",
               drop_text(drops), model_lost);
      $display("rx_line_rate: page layout %0.2f%% warm (%0d cold pages for %0d page uses), IOTLB hit ratio seen %0.2f%% (%0d buffer-page walk reads)",
               100.0 * (1.0 - real'(cold) / real'(uses)), cold, uses,
               100.0 * (1.0 - real'(walks) / real'(uses)), walks);
      hep_check::equal(model_lost, 0, "frames that found no descriptor in the model");
      hep_check::equal(ring_frames(rings), warm + frames, "frames written back into the rings");
      // Starts fall on whole cycles, so line rate reads as 99.99 Gb/s or so
      target(mix ? "rx_line_rate_mix" : "rx_line_rate_256", offered_gbps, "Gb/s", 100.0,
             offered_gbps >= 99.9 && driver.mismatches == 0 && driver.waiting_frames() == 0 &&
             drops[CNT_DROP_OVERFLOW] == 0 && drops[CNT_DROP_NO_DESC] == 0);
    endtask

    // =========================================================================
    // tx_line_rate
    // =========================================================================

    // One port's host TX from eight rings of four VFs at 1 us read latency,
    // with one fresh buffer in twenty so that about 95% of page uses hit the
    // IOTLB, and both MAC sinks taking beats at no more than line rate. The
    // rate is taken over FRAMES frames after warm-up, against 100 GbE with 20
    // bytes of preamble and gap a frame. TX_LENGTH sets one frame length for
    // every ring, and TX_MIX gives pairs of rings 256, 257 to 1,500, 1,501 to
    // 4,096 and 4,097 to 9,216 bytes.
    localparam real LINE_MBYTES_PER_S = 12500.0;
    localparam int  WIRE_GAP_BYTES    = 20;

    task tx_line_rate();
      int length = 1500;
      int frames = 2000;
      int warm = 200;
      bit mix = 0;
      int low[8];
      int high[8];
      hep_driven_ring rings[$];
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned start;
      longint unsigned wire_bytes = 0;
      longint unsigned walks;
      longint unsigned uses = 0;
      longint unsigned warm_walks;
      longint unsigned warm_uses;
      longint unsigned cycles;
      real mpps;
      real gbps;
      real line_mpps;

      void'($value$plusargs("TX_LENGTH=%d", length));
      void'($value$plusargs("TX_MIX=%d", mix));
      void'($value$plusargs("FRAMES=%d", frames));
      foreach (low[r]) begin
        int band = r / 2;
        low[r] = !mix ? length : (band == 0) ? 256 : (band == 1) ? 257 : (band == 2) ? 1501 : 4097;
        high[r] = !mix ? length : (band == 0) ? 256 : (band == 1) ? 1500 : (band == 2) ? 4096 : 9216;
      end
      bring_up(4);
      env.fault_queue_setup();
      for (int p = 0; p < NUM_PORTS; p++) env.mac_tx[p].line_rate = 1;
      driver = new(env);
      for (int f = 1; f <= 4; f++) begin
        vf_up(f);
        for (int l = 0; l < 2; l++) begin
          hep_driven_ring ring;
          int r = 2 * (f - 1) + l;
          int window = (high[r] > 4096) ? 6 : (high[r] > 1000) ? 16 : 48;
          load_ring(f, l, 1, 7, window, high[r], (high[r] + 4095) / 4096 * 4096, 50, ring);
          ring.length_min = low[r];
          ring.length_max = high[r];
          rings.push_back(ring);
          // Warm-up also takes the first, cold use of every buffer of the ring
          warm += window;
        end
      end
      foreach (rings[r]) driver.fill(rings[r]);
      fork
        driver.run();
      join_none

      // Walks and page uses up to the end of warm-up, so that the hit ratio
      // is that of the measured frames
      start = env.vif.cycle;
      while (env.mac_tx[0].received.size() < warm && env.vif.cycle < start + 400 * warm)
        env.wait_cycles(8);
      driver.hit_ratio(warm_walks, warm_uses);
      foreach (env.model.outcomes[i])
        if (env.model.outcomes[i].kind == OUT_TX_SENT) warm_uses += env.model.outcomes[i].phys.size();
      while (env.mac_tx[0].received.size() < warm + frames &&
             env.vif.cycle < start + 400 * (warm + frames))
        env.wait_cycles(64);
      // A run too slow for the bound is measured over the frames it sent
      if (!hep_check::ok(env.mac_tx[0].received.size() >= warm + frames,
                         $sformatf("%0d of %0d frames sent on port 0 within %0d cycles",
                                   env.mac_tx[0].received.size(), warm + frames, 400 * (warm + frames))))
        frames = env.mac_tx[0].received.size() - warm;
      if (frames < 2) return;
      for (int i = warm; i < warm + frames; i++)
        wire_bytes += env.mac_tx[0].received[i].length() + WIRE_GAP_BYTES;
      cycles = env.mac_tx[0].received[warm + frames - 1].done_cycle -
               env.mac_tx[0].received[warm - 1].done_cycle;
      load_drain(400000);
      load_checks(4, drops);

      driver.hit_ratio(walks, uses);
      foreach (env.model.outcomes[i])
        if (env.model.outcomes[i].kind == OUT_TX_SENT) uses += env.model.outcomes[i].phys.size();
      mpps = real'(frames) * 450.0 / real'(cycles);
      gbps = real'(wire_bytes) * 8.0 * 0.45 / real'(cycles);
      line_mpps = LINE_MBYTES_PER_S / real'(length + WIRE_GAP_BYTES);
      $display("tx_line_rate: %s from %0d rings on port 0, %0d frames measured after %0d, %0d sent in all, %0d on port 1",
               mix ? "frames of 256 to 9,216 bytes" : $sformatf("%0d-byte frames", length), rings.size(),
               frames, warm, env.mac_tx[0].received.size(), env.mac_tx[1].received.size());
      $display("tx_line_rate: %0.3f Mpps, %0.2f Gb/s with 20 bytes a frame, IOTLB hit ratio seen %0.2f%% (%0d buffer-page walk reads for %0d page uses), drops by reason:%s",
               mpps, gbps, 100.0 * (1.0 - real'(walks) / real'(uses)), walks, uses, drop_text(drops));
      $display("tx_line_rate: after warm-up, IOTLB hit ratio seen %0.2f%% (%0d buffer-page walk reads for %0d page uses)",
               100.0 * (1.0 - real'(walks - warm_walks) / real'(uses - warm_uses)),
               walks - warm_walks, uses - warm_uses);
      if (mix)
        target("tx_line_rate_mix", gbps, "Gb/s", 100.0, gbps >= 99.0 && env.mac_tx[1].received.size() == 0);
      else
        target($sformatf("tx_line_rate_%0d", length), mpps, "Mpps", line_mpps,
               mpps >= 0.99 * line_mpps && env.mac_tx[1].received.size() == 0);
    endtask

    // =========================================================================
    // mac_tx_no_gap
    // =========================================================================

    // Both ports at line rate, half of each port's frames forwarded to the
    // other port and half delivered into rings, so RX DMA reads the packet
    // buffers while forwarded frames stream out. The MAC sinks fail on any
    // idle cycle inside a frame.
    task mac_tx_no_gap();
      int frames = 3000;
      int vlans0[$] = '{101, 102, 300, 300};
      int vlans1[$] = '{103, 104, 301, 301};
      hep_frame sent0[$];
      hep_frame sent1[$];
      hep_driven_ring rings[$];
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned delivered_bytes;

      void'($value$plusargs("FRAMES=%d", frames));
      stimulus_state ^= 64'($urandom);
      bring_up(10);
      env.fault_queue_setup();
      load_vfs(1, 4, 0);
      env.instance_map(1, 103, 3);
      env.instance_map(1, 104, 4);
      forward_vf(9);
      env.instance_map(0, 300, 9);
      env.instance_map(1, 301, 9);
      driver = new(env);
      for (int f = 1; f <= 4; f++) begin
        hep_driven_ring ring;
        load_ring(f, 0, 0, 7, 32, 2048, 2048, 50, ring);
        rings.push_back(ring);
      end
      foreach (rings[r]) driver.fill(rings[r]);
      env.wait_cycles(4000);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      fork
        driver.run();
      join_none
      fork
        feed(0, frames, 60, 1500, vlans0, sent0);
        feed(1, frames, 60, 1500, vlans1, sent1);
      join
      load_drain(200000);
      load_checks(9, drops);
      delivered_bytes = ring_bytes(rings);
      $display("mac_tx_no_gap: port 0 %0.1f Gb/s and port 1 %0.1f Gb/s offered, %0d frames delivered (%0d bytes), %0d and %0d frames forwarded",
               wire_gbps(sent0, 0, frames - 1), wire_gbps(sent1, 0, frames - 1),
               ring_frames(rings), delivered_bytes, env.mac_tx[1].received.size(),
               env.mac_tx[0].received.size());
      $display("mac_tx_no_gap: idle cycles inside frames on MAC TX: port 0 %0d, port 1 %0d; drops by reason:%s",
               env.mac_tx[0].gap_cycles_total, env.mac_tx[1].gap_cycles_total, drop_text(drops));
      hep_check::equal(model_lost, 0, "frames that found no descriptor in the model");
      target("mac_tx_gap_cycles", real'(env.mac_tx[0].gap_cycles_total + env.mac_tx[1].gap_cycles_total),
             "cycles", 0.0, env.mac_tx[0].gap_cycles_total + env.mac_tx[1].gap_cycles_total == 0);
    endtask

    // =========================================================================
    // tx_read_remap
    // =========================================================================

    // A TX read held past the invalidation of its page, and another that
    // times out. Neither record may be written before its read ends, and the
    // held frame carries the data from before the remap.
    task tx_read_remap();
      int pair = 6;
      int timeout = 6000;
      bit [63:0] base;
      bit [63:0] held_iova = 64'h0000_0000_0300_0100;
      bit [63:0] lost_iova = 64'h0000_0000_0310_0100;
      bit [63:0] held_phys;
      bit [63:0] lost_phys;
      bit [63:0] record = env.host.alloc(4096, 4096, 1);
      bit [31:0] cookie_held = 32'hD11_0001;
      bit [31:0] cookie_lost = 32'hD11_0002;
      hep_outcome lost_outcome;
      longint unsigned held_seen;
      longint unsigned lost_issued = 0;
      longint unsigned completion_end;
      int record_held;
      int record_lost;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.mmio_write(0, 20'h90000, timeout);
      base = env.ring_memory(1, ring_iova, 4);
      env.queue_assign(pair, 1, 0);
      env.ring_setup(pair, 1, base, 4, 1, 1);
      held_phys = env.tables[1].map_buffer(held_iova, 1000, 1, 0);
      lost_phys = env.tables[1].map_buffer(lost_iova, 1000, 1, 0);
      for (int b = 0; b < 1000; b++) begin
        env.host.write8(held_phys + b, 8'(b * 5 + 1));
        env.host.write8(lost_phys + b, 8'(b * 9 + 2));
      end
      env.write_descriptor(1, base, 0, held_iova, 1000);
      env.write_descriptor(1, base, 1, lost_iova, 1000);
      env.responder.hold_range(held_phys & ~64'hFFF, 4096);
      env.host.inject(lost_phys & ~64'hFFF, 4096, INJECT_NO_COMPLETION);

      // Expected outcomes: the held frame with its old data, the lost one failed
      env.ring_tail(pair, 1, 2);
      lost_outcome = env.model.tx_ring[pair].used[1];
      lost_outcome.kind = OUT_TX_FAILED;
      lost_outcome.wb_status = DESC_ST_READ_ERROR;
      lost_outcome.wb_length = 0;
      env.model.counters[1][CNT_TX_SENT]--;
      env.model.count(1, CNT_TX_ERROR);

      held_seen = env.vif.cycle;
      while (env.responder.held_count() == 0 && env.vif.cycle < held_seen + 20000) env.wait_cycles(4);
      held_seen = env.vif.cycle;
      if (!hep_check::ok(env.responder.held_count() > 0, "no read of the held page issued")) return;
      env.wait_cycles(200);
      foreach (env.monitor.read_log[i])
        if ((env.monitor.read_log[i].first_byte() & ~64'hFFF) == (lost_phys & ~64'hFFF) &&
            env.monitor.read_log[i].cycle > lost_issued)
          lost_issued = env.monitor.read_log[i].cycle;
      hep_check::ok(lost_issued > 0, "no read of the lost page issued");

      // Remap both pages and invalidate them one by one
      begin
        bit [63:0] fresh = env.host.alloc(8192);
        env.host.fill(fresh, 8192, 8'hEE);
        env.tables[1].map(held_iova & ~64'hFFF, fresh, PAGE_4K, 1, 0);
        env.tables[1].map(lost_iova & ~64'hFFF, fresh + 4096, PAGE_4K, 1, 0);
      end
      env.invalidate(1, 0, held_iova & ~64'hFFF, 0, cookie_held, record);
      env.invalidate(1, 0, lost_iova & ~64'hFFF, 0, cookie_lost, record + 8);
      env.wait_cycles(1500);
      hep_check::equal(env.record_write(record, cookie_held), -1,
                       "completion record of the held page written while its read is held");

      // The held read is released before its timeout, the lost one times out
      env.responder.release_holds();
      while (env.responder.pending_for(1) > 0 || env.rc.queued_completions() > 0)
        env.wait_cycles(1);
      completion_end = env.rc.completion_done[1];
      hep_check::ok(completion_end < held_seen + timeout,
                    "held read released after its own timeout");
      env.wait_record(record, cookie_held, 4000, record_held);
      if (record_held >= 0) begin
        longint signed after = longint'(env.host.writes[record_held].cycle) -
                               longint'(completion_end);
        hep_check::ok(after > 0, "record of the held page before its last completion");
        target("tx_read_remap_record_latency", real'(after), "cycles", real'(RECORD_BOUND),
               after > 0 && after <= RECORD_BOUND);
      end
      env.wait_record(record + 8, cookie_lost, timeout + 2000, record_lost);
      if (record_lost >= 0) begin
        longint signed after = longint'(env.host.writes[record_lost].cycle) -
                               longint'(lost_issued + timeout);
        hep_check::ok(after >= 0, $sformatf("record of the lost page %0d cycles before its read timed out",
                                           -after));
        $display("tx_read_remap: record of the timed-out page %0d cycles after the timeout", after);
        hep_check::ok(after <= RECORD_BOUND,
                      $sformatf("record of the lost page %0d cycles after its timeout", after));
      end

      // A new frame from the remapped page carries the new data
      env.write_descriptor(1, base, 2, held_iova, 600);
      env.ring_tail(pair, 1, 3);
      env.wait_quiet(40000);
      env.check_all();
    endtask

    // =========================================================================
    // vf_flr_load
    // =========================================================================

    // Runs RX and TX of VFs 1 to 8 at full load from reset, with or without an
    // FLR of VF 1, and returns the other VFs' RX frames and bytes written back
    // over a window that starts at the FLR
    task flr_load_phase(bit with_flr, output longint unsigned frames, output longint unsigned bytes,
                        output longint unsigned tx_frames);
      int vlans[$];
      int others[$];
      hep_frame sent[$];
      hep_driven_ring rx_rings[$];
      hep_driven_ring tx_rings[$];
      hep_driven_ring other_tx[$];
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned start;
      longint unsigned flr_at;
      int flr_offset = 12000;
      int window_cycles = 20000;
      int timeout = 4000;
      longint unsigned window_start;
      longint unsigned tx_before;
      longint unsigned latency_sum = 0;

      stimulus_state = 64'h1234_5678_9ABC_DEF0;
      model_lost = 0;
      fed.delete();
      feed_stop = 0;
      env.model.forget_history();
      env.board.messages_from = 0;
      env.host.writes.delete();
      env.monitor.read_log.delete();
      env.monitor.silent_from.delete();
      env.responder.release_holds();
      env.rc.completion_done.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.mac_tx[p].received.delete();
        env.mac_rx[p].sent.delete();
      end

      bring_up(10);
      env.fault_queue_setup();
      env.mmio_write(0, 20'h90000, timeout);
      load_vfs(1, 8, 0);
      driver = new(env);
      driver.tx_length_min = 1500;
      driver.tx_length_max = 1500;
      for (int f = 1; f <= 8; f++) begin
        hep_driven_ring ring;
        env.mmio_write(0, 20'h98000 + 20'(8 * f), 1);
        load_ring(f, 0, 0, 7, 48, 2048, 2048, 50, ring);
        rx_rings.push_back(ring);
        load_ring(f, 0, 1, 7, 8, 1500, 2048, 0, ring);
        tx_rings.push_back(ring);
        if (f > 1) other_tx.push_back(ring);
        vlans.push_back(100 + f);
        if (f > 1) others.push_back(100 + f);
      end
      env.flush_writes();
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      foreach (rx_rings[r]) driver.fill(rx_rings[r]);
      env.wait_cycles(3000);
      start = env.vif.cycle;
      foreach (tx_rings[r]) driver.fill(tx_rings[r]);
      fork
        driver.run();
      join_none

      // VF 1's frames stop well before its FLR, so none is in flight at it
      fork
        begin
          feed(0, 250, 252, 1500, vlans, sent);
          feed(0, 1000, 252, 1500, others, sent);
        end
        begin
          flr_at = start + flr_offset;
          if (with_flr) begin
            env.wait_cycles(flr_offset - 2000);
            env.responder.hold_function[1] = 1;
            env.wait_cycles(2000);
            vf_flr_under_load(rx_rings[0], tx_rings[0], flr_at);
          end else begin
            env.wait_cycles(flr_offset);
          end
          window_start = start + flr_offset;
          tx_before = ring_frames(other_tx);
          while (env.vif.cycle < window_start + window_cycles) env.wait_cycles(1);
          tx_frames = ring_frames(other_tx) - tx_before;
        end
      join
      load_drain(200000);
      load_checks(8, drops);

      // Frames of VFs 2 to 8 that started in the window and were written back
      // by its end plus 2,000 cycles, a test bound on delivery latency
      frames = 0;
      bytes = 0;
      foreach (fed[i]) begin
        hep_frame frame = fed[i].frame;
        if (fed[i].func < 2 || fed[i].kind != OUT_DELIVER || frame.sof_cycle < window_start ||
            frame.sof_cycle >= window_start + window_cycles)
          continue;
        if (frame.done_cycle == 0 || frame.done_cycle > window_start + window_cycles + 2000) continue;
        frames++;
        bytes += frame.length();
        latency_sum += frame.done_cycle - frame.sof_cycle;
      end
      $display("vf_flr_load: %s FLR, offered %0.1f Gb/s, VFs 2 to 8 delivered %0d RX frames (%0d bytes) started in %0d cycles from cycle %0d of the run, mean %0.0f cycles from start of frame to writeback seen, and sent %0d TX frames; drops by reason:%s",
               with_flr ? "with" : "without", wire_gbps(sent, 0, sent.size() - 1), frames, bytes,
               window_cycles, flr_offset, real'(latency_sum) / real'((frames > 0) ? frames : 1),
               tx_frames, drop_text(drops));
      hep_check::equal(model_lost, 0, "frames that found no descriptor in the model");
    endtask

    // FLR of VF 1 with its reads held: every other one is dropped by the host
    // and times out, the rest complete 600 cycles after the FLR
    task vf_flr_under_load(hep_driven_ring rx_ring, hep_driven_ring tx_ring,
                           output longint unsigned flr_at);
      int held = 0;
      int dropped = 0;
      int tags[$];
      longint unsigned last_timeout = 0;
      longint unsigned step3_end;
      int timeout = 4000;

      driver.collect(tx_ring);
      driver.collect(rx_ring);
      void'(env.board.check_messages());
      env.board.messages_from = env.monitor.link_order;
      tx_ring.halted = 1;
      rx_ring.halted = 1;
      hep_check::equal(rx_ring.waiting.size(), 0, "VF 1 RX frames in flight at its FLR");
      env.vf_flr(1);
      flr_at = env.vif.cycle;
      env.monitor.silent_from[1] = flr_at + QUIESCE_BOUND;
      env.model.abort_used(env.model.tx_ring[tx_ring.pair], 1);
      env.model.abort_used(env.model.rx_ring[rx_ring.pair], 1);
      foreach (env.responder.pending[tag])
        if (env.responder.pending[tag].request.requester_id[7:0] == 1) tags.push_back(tag);
      foreach (tags[i]) begin
        hep_host_read read = env.responder.pending[tags[i]];
        held++;
        if (held % 2 == 0) begin
          dropped++;
          if (read.request.cycle + timeout > last_timeout) last_timeout = read.request.cycle + timeout;
          env.responder.outstanding_bytes -= read.request.request_bytes();
          env.responder.pending.delete(tags[i]);
          env.monitor.release_tag(tags[i]);
        end
      end
      $display("vf_flr_load: FLR of VF 1 at cycle %0d with %0d reads outstanding, %0d left to time out",
               flr_at, held, dropped);
      hep_check::ok(held >= 2 && dropped >= 1, "VF 1 reads in flight at its FLR");
      env.wait_cycles(600);
      env.responder.hold_function.delete(1);
      while (env.responder.pending_for(1) > 0) env.wait_cycles(1);
      step3_end = env.rc.completion_done.exists(1) ? env.rc.completion_done[1] : flr_at;
      if (last_timeout > step3_end) step3_end = last_timeout;
      fork
        flr_wait(1, step3_end, "vf_flr_load_quiesce");
      join_none
    endtask

    task vf_flr_load();
      longint unsigned frames_flr;
      longint unsigned bytes_flr;
      longint unsigned tx_flr;
      longint unsigned frames_plain;
      longint unsigned bytes_plain;
      longint unsigned tx_plain;
      real frame_ratio;
      real byte_ratio;

      flr_load_phase(1, frames_flr, bytes_flr, tx_flr);
      flr_load_phase(0, frames_plain, bytes_plain, tx_plain);
      frame_ratio = real'(frames_flr) / real'((frames_plain > 0) ? frames_plain : 1);
      byte_ratio = real'(bytes_flr) / real'((bytes_plain > 0) ? bytes_plain : 1);
      $display("vf_flr_load: VFs 2 to 8 RX frames %0d with the FLR and %0d without (%0.2f%%), bytes %0d and %0d (%0.2f%%), TX frames %0d and %0d",
               frames_flr, frames_plain, 100.0 * frame_ratio, bytes_flr, bytes_plain,
               100.0 * byte_ratio, tx_flr, tx_plain);
      target("vf_flr_load_other_frames", 100.0 * frame_ratio, "%", 99.0,
             frame_ratio >= 0.99 && frame_ratio <= 1.01);
      target("vf_flr_load_other_bytes", 100.0 * byte_ratio, "%", 99.0,
             byte_ratio >= 0.99 && byte_ratio <= 1.01);
    endtask

    // =========================================================================
    // vf_flr_repeat
    // =========================================================================

    // Ends of a function reset, polled through VF_ID, against step 3's end
    task flr_measure(int f, longint unsigned step3_end, output longint signed after);
      longint unsigned start = env.vif.cycle;
      longint unsigned previous = start;
      longint unsigned attempt = start;
      bit ready = 0;
      after = -1;
      while (!ready && env.vif.cycle < start + 60000) begin
        bit [63:0] data;
        bit [2:0] status;
        previous = attempt;
        attempt = env.vif.cycle;
        env.mmio_read_raw(env.bar_address(f, 20'h0), 8, data, status);
        ready = status == 3'b000 && data[6:0] == f;
      end
      if (!hep_check::ok(ready, $sformatf("VF %0d still in reset after 60,000 cycles", f))) return;
      after = longint'(attempt) - longint'(step3_end);
      hep_check::ok(after <= FLR_BOUND + longint'(attempt - previous),
                    $sformatf("VF %0d reset ended %0d cycles after step 3, polled every %0d", f,
                              after, attempt - previous));
    endtask

    // 100 FLRs of VF 1, each with TX data reads held across it, while VFs 2
    // to 5 receive frames through the driver
    task vf_flr_repeat();
      int resets = 100;
      int pair = 2;
      int vlans[$] = '{102, 103, 104, 105};
      hep_frame sent[$];
      hep_driven_ring rings[$];
      bit [63:0] base;
      bit [63:0] buffers[4];
      longint unsigned drops[NUM_COUNTERS];
      longint signed worst = 0;
      longint signed total = 0;

      void'($value$plusargs("FLRS=%d", resets));
      stimulus_state ^= 64'($urandom);
      bring_up(6);
      env.fault_queue_setup();
      vf_up(1);
      load_vfs(2, 4, 0);
      driver = new(env);
      for (int f = 2; f <= 5; f++) begin
        hep_driven_ring ring;
        load_ring(f, 0, 0, 7, 64, 2048, 2048, 50, ring);
        rings.push_back(ring);
      end
      foreach (rings[r]) driver.fill(rings[r]);
      base = env.ring_memory(1, pair_ring_iova(pair, 1), 4);
      env.queue_assign(pair, 1, 0);
      for (int i = 0; i < 4; i++) begin
        bit [63:0] phys;
        buffers[i] = pair_buffer_iova(pair, 1) + 64'(i) * 16384;
        phys = env.tables[1].map_buffer(buffers[i], 3000, 1, 0);
        for (int b = 0; b < 3000; b++) env.host.write8(phys + b, 8'(b + i));
        env.responder.hold_range(phys & ~64'hFFF, 4096);
      end
      env.wait_cycles(4000);
      fork
        driver.run();
      join_none
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 200;
      fork
        feed(0, 1000000, 252, 1500, vlans, sent);
      join_none

      for (int n = 0; n < resets; n++) begin
        longint unsigned wait_start;
        longint unsigned step3_end;
        longint signed after;
        if (n > 0) env.enable_function(1);
        env.ring_setup(pair, 1, base, 4, 1, 0);
        for (int i = 0; i < 4; i++) env.write_descriptor(1, base, i, buffers[i], 3000);
        env.ring_tail(pair, 1, 4);
        wait_start = env.vif.cycle;
        while (env.responder.held_count() == 0 && env.vif.cycle < wait_start + 10000)
          env.wait_cycles(4);
        hep_check::ok(env.responder.held_count() > 0,
                      $sformatf("no VF 1 read held before FLR %0d", n));
        env.wait_cycles(50 * (n % 8));

        env.vf_flr(1);
        env.monitor.silent_from[1] = env.vif.cycle + QUIESCE_BOUND;
        env.model.abort_used(env.model.tx_ring[pair], 1);
        env.wait_cycles(100 + 100 * (n % 5));
        env.responder.release_holds();
        while (env.responder.pending_for(1) > 0) env.wait_cycles(1);
        step3_end = env.rc.completion_done.exists(1) ? env.rc.completion_done[1] : env.vif.cycle;
        flr_measure(1, step3_end, after);
        env.monitor.silent_from.delete(1);
        foreach (buffers[i]) env.responder.hold_range(phys_of(1, buffers[i]) & ~64'hFFF, 4096);
        if (after > worst) worst = after;
        total += after;
        if (hep_check::errors > 0) break;
      end
      feed_stop = 1;
      env.wait_cycles(200);
      env.responder.release_holds();
      load_drain(100000);
      load_checks(5, drops);
      $display("vf_flr_repeat: %0d FLRs of VF 1, reset end after step 3: worst %0d cycles, mean %0.1f; VFs 2 to 5 wrote back %0d frames; drops by reason:%s",
               resets, worst, real'(total) / real'(resets), ring_frames(rings), drop_text(drops));
      target("vf_flr_repeat_worst", real'(worst), "cycles", real'(FLR_BOUND), worst <= FLR_BOUND);
      hep_check::equal(model_lost, 0, "frames that found no descriptor in the model");
    endtask

    // =========================================================================
    // pf_flr_repeat
    // =========================================================================

    // Initiate Function Level Reset of the PF
    task pf_flr();
      env.cfg_write(0, 12'h048, 32'h0000_8000, 4'b0010);
    endtask

    // The PF's BAR, command and HEP_ID answer only after its reset has ended.
    // Configuration writes during the reset may be refused, so their status is
    // not checked.
    task pf_flr_measure(longint unsigned step3_end, output longint signed after);
      longint unsigned start = env.vif.cycle;
      longint unsigned previous = start;
      longint unsigned attempt = start;
      bit ready = 0;
      after = -1;
      while (!ready && env.vif.cycle < start + 60000) begin
        bit [31:0] data;
        bit [2:0] status;
        bit [63:0] value;
        previous = attempt;
        attempt = env.vif.cycle;
        // Without repeats, so that each poll places the end
        env.cfg_request(1, 0, 12'h010, env.pf_bar[31:0], 4'hF, data, status, 0, 0);
        env.cfg_request(1, 0, 12'h014, env.pf_bar[63:32], 4'hF, data, status, 0, 0);
        env.cfg_request(1, 0, 12'h004, 32'h0000_0106, 4'hF, data, status, 0, 0);
        env.mmio_read_raw(env.bar_address(0, 20'h0), 8, value, status);
        ready = status == 3'b000 && value[31:0] == 32'h4845_5001;
      end
      if (!hep_check::ok(ready, "PF still in reset after 60,000 cycles")) return;
      after = longint'(attempt) - longint'(step3_end);
      hep_check::ok(after <= FLR_BOUND + longint'(attempt - previous),
                    $sformatf("PF reset ended %0d cycles after step 3, polled every %0d", after,
                              attempt - previous));
    endtask

    function longint unsigned last_completion();
      longint unsigned last = 0;
      foreach (env.rc.completion_done[f]) if (env.rc.completion_done[f] > last) last = env.rc.completion_done[f];
      return last;
    endfunction

    // The model after a PF FLR: everything cleared except the bus number
    function void model_pf_flr();
      bit [7:0] bus = env.model.bus;
      env.model.reset_all();
      env.model.bus = bus;
    endfunction

    // A PF FLR under RX, TX and forwarding traffic, then a second one at once
    // with PF TX reads held across it
    task pf_flr_repeat();
      int vlans[$] = '{101, 102, 103};
      int forward_vlans[$] = '{300};
      hep_frame sent[$];
      hep_frame forwarded[$];
      hep_driven_ring rings[$];
      hep_driven_ring tx_ring;
      bit [63:0] pf_buffers[4];
      bit hold_all = 0;
      longint unsigned step3_end;
      longint unsigned left_before[NUM_PORTS];
      longint signed after[2];
      bit [63:0] base;

      stimulus_state ^= 64'($urandom);
      bring_up(10);
      env.fault_queue_setup();
      load_vfs(1, 3, 0);
      forward_vf(9);
      vf_up(4);
      driver = new(env);
      driver.tx_length_min = 4000;
      driver.tx_length_max = 4000;
      for (int f = 1; f <= 3; f++) begin
        hep_driven_ring ring;
        load_ring(f, 0, 0, 7, 48, 2048, 2048, 50, ring);
        rings.push_back(ring);
      end
      load_ring(4, 0, 1, 5, 8, 4096, 8192, 0, tx_ring);
      // With +HOLD_ALL the descriptor and walk reads of VF 4 are held too
      void'($value$plusargs("HOLD_ALL=%d", hold_all));
      foreach (rings[r]) driver.fill(rings[r]);
      if (hold_all) env.responder.hold_function[4] = 1;
      driver.fill(tx_ring);
      foreach (tx_ring.slot_buffer[i])
        env.responder.hold_range(driver.buffer_phys(4, tx_ring.slot_buffer[i]) & ~64'hFFF, 8192);
      env.wait_cycles(4000);
      fork
        driver.run();
      join_none
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      fork
        feed(0, 1000000, 252, 1500, vlans, sent);
        feed(1, 1000000, 60, 1500, forward_vlans, forwarded);
      join_none
      env.wait_cycles(6000);
      hep_check::ok(env.responder.held_count() > 0, "no VF 4 read held before the first PF FLR");

      // First PF FLR: whatever left the ports before it must be whole frames
      // VF Enable is cleared by the reset, so no VF may issue again in this test
      feed_stop = 1;
      env.mac_rx[0].queue.delete();
      env.mac_rx[1].queue.delete();
      driver.stopped = 1;
      for (int p = 0; p < NUM_PORTS; p++) left_before[p] = env.mac_tx[p].received.size();
      pf_flr();
      // Writes accepted before the quiesce point may still carry the old
      // Max_Payload_Size, which the model has already reset
      env.monitor.mps_bytes = MPS_BYTES_MAX;
      for (int f = 0; f <= 9; f++) env.monitor.silent_from[f] = env.vif.cycle + QUIESCE_BOUND;
      env.wait_cycles(300);
      env.responder.release_holds();
      while (env.responder.pending.size() > 0) env.wait_cycles(1);
      step3_end = last_completion();
      pf_flr_measure(step3_end, after[0]);
      model_pf_flr();
      env.monitor.mps_bytes = env.model.mps_bytes;
      env.monitor.silent_from.delete(0);
      for (int p = 0; p < NUM_PORTS; p++)
        for (int r = 0; r < env.mac_tx[p].received.size(); r++) begin
          bit found = 0;
          hep_frame seen = env.mac_tx[p].received[r];
          foreach (forwarded[i]) if (forwarded[i].same_bytes(seen.bytes)) found = 1;
          hep_check::ok(found, $sformatf("port %0d sent a frame that was not forwarded to it", p));
        end
      for (int p = 0; p < NUM_PORTS; p++) env.mac_tx[p].received.delete();
      env.model.forget_history();
      env.mac_rx[0].queue.delete();
      env.mac_rx[1].queue.delete();

      // Second PF FLR at once, with PF TX reads held
      env.enable_function(0);
      base = env.ring_memory(0, 0, 4);
      env.queue_assign(1, 0, 0);
      env.ring_setup(1, 1, base, 4, 0, 0);
      for (int i = 0; i < 4; i++) begin
        pf_buffers[i] = env.host.alloc(8192);
        for (int b = 0; b < 3000; b++) env.host.write8(pf_buffers[i] + b, 8'(b ^ i));
        env.write_descriptor(0, base, i, pf_buffers[i], 3000);
        env.responder.hold_range(pf_buffers[i], 4096);
      end
      env.ring_tail(1, 1, 4);
      begin
        longint unsigned wait_start = env.vif.cycle;
        while (env.responder.held_count() == 0 && env.vif.cycle < wait_start + 10000)
          env.wait_cycles(4);
      end
      hep_check::ok(env.responder.held_count() > 0, "no PF read held before the second PF FLR");
      pf_flr();
      env.monitor.mps_bytes = MPS_BYTES_MAX;
      env.monitor.silent_from[0] = env.vif.cycle + QUIESCE_BOUND;
      env.model.abort_used(env.model.tx_ring[1], 0);
      env.wait_cycles(400);
      env.responder.release_holds();
      while (env.responder.pending.size() > 0) env.wait_cycles(1);
      step3_end = last_completion();
      pf_flr_measure(step3_end, after[1]);
      model_pf_flr();
      env.monitor.mps_bytes = env.model.mps_bytes;
      env.monitor.silent_from.delete(0);

      // Nothing of the held frames leaves, and every counter row is clear
      env.wait_cycles(2000);
      hep_check::equal(env.mac_tx[0].received.size() + env.mac_tx[1].received.size(), 0,
                       "frames sent after the PF FLRs");
      env.enumerate(2);
      env.enable_function(0);
      begin
        longint unsigned drops[NUM_COUNTERS];
        rows_check(10, drops);
      end
      $display("pf_flr_repeat: reset end after step 3: %0d and %0d cycles; %0d and %0d frames left ports 0 and 1 before the first",
               after[0], after[1], left_before[0], left_before[1]);
      hep_check::equal(model_lost, 0, "frames that found no descriptor in the model");
      target("pf_flr_repeat_worst", real'((after[0] > after[1]) ? after[0] : after[1]), "cycles",
             real'(FLR_BOUND), after[0] >= 0 && after[1] >= 0 && after[0] <= FLR_BOUND &&
             after[1] <= FLR_BOUND);
    endtask

    // =========================================================================
    // vf_hold_isolation
    // =========================================================================

    // Every read of VF 4 (descriptor, walk and data) is held by the host while
    // VFs 1 to 3 receive at line rate. Their frames must keep flowing.
    task vf_hold_isolation();
      int frames = 1500;
      int vlans[$] = '{101, 102, 103};
      hep_frame sent[$];
      hep_driven_ring rings[$];
      hep_driven_ring tx_ring;
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned latency_sum = 0;
      longint unsigned latency_max = 0;
      int delivered = 0;

      void'($value$plusargs("FRAMES=%d", frames));
      stimulus_state ^= 64'($urandom);
      bring_up(4);
      env.fault_queue_setup();
      env.mmio_write(0, 20'h90000, 1000000);
      load_vfs(1, 3, 0);
      vf_up(4);
      driver = new(env);
      driver.tx_length_min = 4000;
      driver.tx_length_max = 4000;
      for (int f = 1; f <= 3; f++) begin
        hep_driven_ring ring;
        load_ring(f, 0, 0, 7, 48, 2048, 2048, 50, ring);
        rings.push_back(ring);
      end
      load_ring(4, 0, 1, 5, 8, 4096, 8192, 0, tx_ring);
      foreach (rings[r]) driver.fill(rings[r]);
      env.wait_cycles(4000);
      env.responder.hold_function[4] = 1;
      driver.fill(tx_ring);
      fork
        driver.run();
      join_none
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      feed(0, frames, 252, 1500, vlans, sent);
      env.wait_mac_idle(2000);
      hep_check::ok(env.responder.held_count() > 0, "no read of VF 4 held");
      $display("vf_hold_isolation: %0d reads of VF 4 held at the end of the traffic",
               env.responder.held_count());
      env.responder.release_holds();
      load_drain(200000);
      load_checks(4, drops);
      foreach (fed[i])
        if (fed[i].kind == OUT_DELIVER && fed[i].frame.done_cycle != 0) begin
          longint unsigned latency = fed[i].frame.done_cycle - fed[i].frame.sof_cycle;
          delivered++;
          latency_sum += latency;
          if (latency > latency_max) latency_max = latency;
        end
      $display("vf_hold_isolation: %0d frames of VFs 1 to 3 at %0.1f Gb/s, %0d delivered, start of frame to writeback seen: mean %0.0f, worst %0d cycles; drops by reason:%s",
               frames, wire_gbps(sent, 0, sent.size() - 1), delivered,
               real'(latency_sum) / real'((delivered > 0) ? delivered : 1), latency_max,
               drop_text(drops));
      target("vf_hold_isolation_lost", real'(frames - delivered), "frames", 0.0,
             model_lost == 0 && delivered == frames);
    endtask

    // =========================================================================
    // tx_port_holdoff
    // =========================================================================

    // Port 0's MAC stops accepting for 50 us while port 1's host TX runs on
    task tx_port_holdoff();
      int hold_cycles = 22500;
      int invalidation_cycles;
      hep_driven_ring rings[$];
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned start;
      longint unsigned hold_start;
      real rate_before;
      real rate_during;

      int frames;
      bring_up(4);
      env.fault_queue_setup();
      for (int p = 0; p < NUM_PORTS; p++) env.mac_tx[p].line_rate = 1;
      driver = new(env);
      driver.tx_length_min = 1500;
      driver.tx_length_max = 1500;
      for (int f = 1; f <= 4; f++) begin
        vf_up(f);
        if (f > 2) env.mmio_write(0, 20'h98000 + 20'(8 * f), 1);
        for (int l = 0; l < 2; l++) begin
          hep_driven_ring ring;
          load_ring(f, l, 1, 7, 32, 1500, 2048, 0, ring);
          rings.push_back(ring);
        end
      end
      foreach (rings[r]) driver.fill(rings[r]);
      fork
        driver.run();
      join_none
      env.wait_cycles(10000);
      start = env.vif.cycle;
      env.wait_cycles(10000);
      hold_start = env.vif.cycle;
      rate_before = port_wire_gbps(1, start, hold_start, frames);
      env.mac_tx[0].ready_percent = 0;
      env.wait_cycles(2000);
      holdoff_invalidation(rings, invalidation_cycles);
      env.wait_cycles(hold_cycles - int'(env.vif.cycle - hold_start));
      env.mac_tx[0].ready_percent = 100;
      // The first 2,000 cycles of the hold are left out, while frames of port
      // 0 already admitted drain into its TX path
      rate_during = port_wire_gbps(1, hold_start + 2000, hold_start + hold_cycles, frames);
      env.wait_cycles(10000);
      load_drain(200000);
      load_checks(4, drops);
      $display("tx_port_holdoff: port 1 host TX %0.2f Gb/s before and %0.2f Gb/s while port 0 was held for %0d cycles, 20 bytes a frame counted; %0d and %0d frames on ports 0 and 1",
               rate_before, rate_during, hold_cycles, env.mac_tx[0].received.size(),
               env.mac_tx[1].received.size());
      target("tx_port_holdoff_port1", rate_during, "Gb/s", 100.0, rate_during >= 99.0);
      target("tx_port_holdoff_invalidation", real'(invalidation_cycles), "cycles", 512.0,
             invalidation_cycles >= 0 && invalidation_cycles <= 512);
    endtask

    // An invalidation of every page of a VF whose frames wait on port 0 while
    // the port is held, the oldest of them on its ring named. Its completion
    // record is waited for in cycles from the write that queues the command.
    task holdoff_invalidation(hep_driven_ring rings[$], output int cycles);
      bit [63:0] record = env.host.alloc(4096, 4096, 1);
      hep_driven_ring ring = null;
      bit [63:0] buffer;
      longint unsigned issued;
      int index;
      foreach (rings[r])
        if (ring == null && env.model.tx_port[rings[r].func] == 0 && rings[r].posted > 0)
          ring = rings[r];
      cycles = -1;
      if (!hep_check::ok(ring != null, "no frame waits on port 0 during its hold")) return;
      buffer = ring.slot_buffer[ring.head];
      env.invalidate(ring.func, 2, 0, 0, 32'hD020_0001, record, 0);
      issued = env.vif.cycle;
      env.mmio_write(0, 20'h18018, record);
      env.wait_record(record, 32'hD020_0001, 20000, index);
      if (index >= 0) cycles = int'(env.host.writes[index].cycle - issued);
      $display("tx_port_holdoff: invalidation of every page of VF %0d, whose frame at %h waits in pair %0d descriptor %0d, completed in %0d cycles",
               ring.func, buffer, ring.pair, ring.head, cycles);
    endtask

    // =========================================================================
    // tx_ring_mix
    // =========================================================================

    // Eight rings of port 0, four with 9,216-byte and four with 64-byte
    // frames. Every ring must send a frame in every 10,000-cycle window.
    task tx_ring_mix();
      int windows = 6;
      hep_driven_ring rings[$];
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned previous[$];
      int stalled = 0;
      string counts;

      void'($value$plusargs("WINDOWS=%d", windows));
      bring_up(4);
      env.fault_queue_setup();
      driver = new(env);
      for (int f = 1; f <= 4; f++) begin
        vf_up(f);
        for (int l = 0; l < 2; l++) begin
          hep_driven_ring ring;
          bit jumbo = (l == 0);
          load_ring(f, l, 1, 7, jumbo ? 6 : 32, jumbo ? 9216 : 64, jumbo ? 12288 : 256, 0, ring);
          ring.length_min = jumbo ? 9216 : 64;
          ring.length_max = ring.length_min;
          rings.push_back(ring);
        end
      end
      foreach (rings[r]) driver.fill(rings[r]);
      fork
        driver.run();
      join_none
      env.wait_cycles(10000);
      foreach (rings[r]) previous.push_back(rings[r].frames_ok);
      for (int w = 0; w < windows; w++) begin
        env.wait_cycles(10000);
        foreach (rings[r]) begin
          if (rings[r].frames_ok == previous[r]) begin
            stalled++;
            $display("tx_ring_mix: pair %0d sent nothing in window %0d", rings[r].pair, w);
          end
          previous[r] = rings[r].frames_ok;
        end
      end
      load_drain(300000);
      load_checks(4, drops);
      counts = "";
      foreach (rings[r]) counts = {counts, $sformatf(" %0d:%0d", rings[r].pair, rings[r].frames_ok)};
      $display("tx_ring_mix: frames sent per pair%s", counts);
      target("tx_ring_mix_stalled_windows", real'(stalled), "ring windows", 0.0, stalled == 0);
    endtask

    // =========================================================================
    // MSI-X moderation
    // =========================================================================

    function bit [19:0] moderation_offset(int f, int vector);
      return (f == 0) ? 20'h31000 + 20'(8 * vector) : 20'h00800 + 20'(8 * vector);
    endfunction

    task moderation_set(int f, int vector, int interval, int threshold);
      env.mmio_write(f, moderation_offset(f, vector), (64'(threshold) << 16) | 64'(interval));
      env.flush_writes();
    endtask

    // Writeback events of pair q's RX ring and messages of its vector from
    // host write first on: event cycles, frame counts and message cycles
    function void moderation_record(int f, int q, int vector, int first,
                                    ref longint unsigned event_cycle[$], ref int event_count[$],
                                    ref longint unsigned message_cycle[$]);
      hep_ring_model ring = env.model.rx_ring[q];
      bit [63:0] stop;
      bit [63:0] start;
      bit [63:0] message = env.model.msix_address[f][vector];
      event_cycle.delete();
      event_count.delete();
      message_cycle.delete();
      start = env.board.ring_slot_phys(f, ring, 0);
      stop = start + 16 * ring.size();
      for (int i = first; i < env.host.writes.size(); i++) begin
        host_write_t write = env.host.writes[i];
        if (write.address >= start && write.address < stop) begin
          event_cycle.push_back(write.cycle);
          event_count.push_back(write.bytes.size() / 16);
        end else if (write.address == message) begin
          message_cycle.push_back(write.cycle);
        end
      end
    endfunction

    // Compares messages with the model's windows. A message must fall between
    // its window's earliest close and its latest close plus the link delay.
    function void moderation_compare(int f, int vector, string what,
                                     const ref longint unsigned event_cycle[$],
                                     const ref int event_count[$],
                                     const ref longint unsigned message_cycle[$]);
      longint unsigned first_bound[$];
      longint unsigned last_bound[$];
      longint unsigned close_min[$];
      longint unsigned close_max[$];
      int low;
      int high;
      foreach (event_cycle[i]) begin
        first_bound.push_back((event_cycle[i] > EVENT_SLACK) ? event_cycle[i] - EVENT_SLACK : 0);
        last_bound.push_back(event_cycle[i] + EVENT_SLACK);
      end
      env.model.moderation_windows(f, vector, first_bound, last_bound, event_count, close_min,
                                   close_max);
      low = (close_min.size() < close_max.size()) ? close_min.size() : close_max.size();
      high = (close_min.size() > close_max.size()) ? close_min.size() : close_max.size();
      hep_check::ok(message_cycle.size() >= low && message_cycle.size() <= high,
                    $sformatf("%s: %0d messages for %0d events, model expects %0d to %0d", what,
                              message_cycle.size(), event_cycle.size(), low, high));
      if (close_min.size() != close_max.size() || message_cycle.size() != close_min.size()) return;
      foreach (message_cycle[k])
        hep_check::ok(message_cycle[k] >= close_min[k] &&
                      message_cycle[k] <= close_max[k] + MESSAGE_SLACK,
                      $sformatf("%s: message %0d at cycle %0d outside its window %0d to %0d", what,
                                k, message_cycle[k], close_min[k], close_max[k] + MESSAGE_SLACK));
    endfunction

    // VF f with an RX ring on pair 2f of count descriptors of 2,048 bytes
    task moderation_ring(int f, int count);
      env.instance_map(0, 100 + f, f);
      env.default_action(f, ACT_DELIVER, 0);
      rx_ring_up(f, 2 * f, 0, 8, count, pair_ring_iova(2 * f, 0), pair_buffer_iova(2 * f, 0),
                 2048);
    endtask

    function hep_frame moderation_frame(int f);
      return hep_frame::udp4(252, 12'(100 + f), $urandom, $urandom, 1, 2);
    endfunction

    // Frames of 256 bytes (with FCS) at line rate into pair 2 of VF 1, with
    // every descriptor posted before the traffic. Frames that the block drops
    // under RX overflow are found from the writebacks and the model redone.
    task one_ring_line_rate(int frames, output int overflowed, output real offered);
      hep_outcome group[$];
      hep_frame traffic[$];
      int q = 2;
      rx_ring_up(1, q, 0, 12, 0, pair_ring_iova(q, 0), pair_buffer_iova(q, 0), 0);
      for (int i = 0; i < frames; i++) begin
        bit [63:0] buffer = pair_buffer_iova(q, 0) + 64'(i) * 256;
        if (i % 16 == 0) void'(env.tables[1].map_buffer(buffer, 4096));
        env.write_descriptor(1, env.model.rx_ring[q].base, i, buffer, 256);
      end
      env.ring_tail(q, 0, frames);
      env.wait_cycles(4000);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < frames; i++)
        traffic.push_back(hep_frame::udp4(252, 101, $urandom, $urandom, 1, 2));
      send_group(0, traffic, group);
      env.wait_mac_idle(500);
      wait_writes_settle(3000, 200000);
      settle_overflow(q, 0, group, overflowed);
      env.wait_quiet(100000);
      env.check_all();
      offered = real'(frames - 1) * 450.0 /
                real'(traffic[frames - 1].sof_cycle - traffic[0].sof_cycle);
    endtask

    // DR-02 over a long run: one ring takes line rate without RX overflow
    task rx_one_ring_sustained();
      int frames = 4000;
      int overflowed;
      real offered;
      void'($value$plusargs("FRAMES=%d", frames));
      bring_up(2);
      env.fault_queue_setup();
      load_vfs(1, 1, 0);
      one_ring_line_rate(frames, overflowed, offered);
      $display("rx_one_ring_sustained: offered %0.2f Mpps, %0d of %0d frames dropped under RX overflow",
               offered, overflowed, frames);
      target("rx_one_ring_sustained", offered * real'(frames - overflowed) / real'(frames), "Mpps",
             45.3, overflowed == 0 && offered >= 45.2);
    endtask

    // Line rate into one ring with an interval of 4 us: the message rate is
    // bounded by the interval
    task msix_mod_rate();
      int interval = 4;
      int frames = 3000;
      int overflowed;
      real offered;
      longint unsigned event_cycle[$];
      int event_count[$];
      longint unsigned message_cycle[$];
      longint unsigned min_gap = 64'hFFFF_FFFF;
      longint unsigned span;
      int bound;

      void'($value$plusargs("FRAMES=%d", frames));
      void'($value$plusargs("INTERVAL=%d", interval));
      bring_up(2);
      env.fault_queue_setup();
      load_vfs(1, 1, 0);
      moderation_set(1, 1, interval, 0);
      one_ring_line_rate(frames, overflowed, offered);

      moderation_record(1, 2, 1, 0, event_cycle, event_count, message_cycle);
      for (int k = 1; k < message_cycle.size(); k++)
        if (message_cycle[k] - message_cycle[k - 1] < min_gap)
          min_gap = message_cycle[k] - message_cycle[k - 1];
      span = (message_cycle.size() > 1) ? message_cycle[message_cycle.size() - 1] - message_cycle[0] : 0;
      bound = (interval > 0) ? int'(span / (interval * 450)) + 1 : event_cycle.size();
      $display("msix_mod_rate: %0d frames offered at %0.2f Mpps (%0d dropped under RX overflow), %0d writebacks, %0d messages over %0d cycles, closest messages %0d cycles apart, interval %0d cycles",
               frames, offered, overflowed, event_cycle.size(), message_cycle.size(), span, min_gap,
               interval * 450);
      moderation_compare(1, 1, "msix_mod_rate", event_cycle, event_count, message_cycle);
      target("msix_mod_rate_messages", real'(message_cycle.size()), "messages", real'(bound),
             message_cycle.size() <= bound && message_cycle.size() > 1);
    endtask

    // Writeback of descriptor index of pair q, and the first message after it
    task lone_frame(int f, int q, int index, int vector, output longint unsigned writeback,
                    output longint unsigned message);
      int mark = env.host.writes.size();
      bit [63:0] slot = env.board.ring_slot_phys(f, env.model.rx_ring[q], index);
      int found;
      writeback = 0;
      message = 0;
      void'(env.send_frame(0, moderation_frame(f)));
      wait_write_in(slot, 16, mark, 20000, found);
      if (!hep_check::ok(found >= 0, $sformatf("no writeback of VF %0d descriptor %0d", f, index)))
        return;
      writeback = env.host.writes[found].cycle;
      wait_write_in(env.model.msix_address[f][vector], 4, found, 25000, found);
      if (hep_check::ok(found >= 0, $sformatf("no message of VF %0d after descriptor %0d", f, index)))
        message = env.host.writes[found].cycle;
    endtask

    // A lone frame's message comes within its interval, for several intervals
    task msix_mod_lone();
      int intervals[4] = '{10, 3, 0, 1};
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      moderation_ring(1, 16);
      env.wait_cycles(2000);
      foreach (intervals[i]) begin
        longint unsigned writeback;
        longint unsigned message;
        longint signed delay;
        longint signed earliest = longint'(intervals[i]) * 450 - EVENT_SLACK;
        longint signed latest = longint'(intervals[i] + 1) * 450 + 32 + EVENT_SLACK + MESSAGE_SLACK;
        if (intervals[i] == 0) begin
          earliest = 0;
          latest = EVENT_SLACK + MESSAGE_SLACK;
        end
        moderation_set(1, 1, intervals[i], 0);
        lone_frame(1, 2, i, 1, writeback, message);
        delay = longint'(message) - longint'(writeback);
        $display("msix_mod_lone: interval %0d us, message %0d cycles after the writeback, window %0d to %0d",
                 intervals[i], delay, earliest, latest);
        hep_check::ok(message > 0 && delay >= earliest && delay <= latest,
                      $sformatf("interval %0d us: message %0d cycles after its writeback",
                                intervals[i], delay));
        env.wait_cycles((intervals[i] + 2) * 450);
        hep_check::equal(messages_to(env.model.msix_address[1][1], 0), i + 1,
                         $sformatf("messages after %0d lone frames", i + 1));
      end
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // A threshold closes the window long before a 100 us interval: eight
    // frames in one writeback with T 8, then four single writebacks with T 4
    task msix_mod_threshold();
      longint unsigned event_cycle[$];
      int event_count[$];
      longint unsigned message_cycle[$];
      int mark;
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      moderation_ring(1, 64);
      env.wait_cycles(2000);

      moderation_set(1, 1, 100, 8);
      mark = env.host.writes.size();
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 8; i++) void'(env.send_frame(0, moderation_frame(1)));
      env.wait_cycles(3000);
      moderation_record(1, 2, 1, mark, event_cycle, event_count, message_cycle);
      $display("msix_mod_threshold: T 8, %0d writebacks of %0d descriptors, %0d messages",
               event_cycle.size(), (event_count.size() > 0) ? event_count[0] : 0,
               message_cycle.size());
      moderation_compare(1, 1, "threshold 8", event_cycle, event_count, message_cycle);
      if (hep_check::ok(message_cycle.size() == 1 && event_cycle.size() > 0,
                        "one message for eight frames at threshold 8"))
        target("msix_mod_threshold_8_delay",
               real'(longint'(message_cycle[0]) - longint'(event_cycle[event_cycle.size() - 1])),
               "cycles", real'(MESSAGE_SLACK + EVENT_SLACK),
               message_cycle[0] <= event_cycle[event_cycle.size() - 1] + MESSAGE_SLACK + EVENT_SLACK);

      moderation_set(1, 1, 100, 4);
      mark = env.host.writes.size();
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 600;
      for (int i = 0; i < 4; i++) void'(env.send_frame(0, moderation_frame(1)));
      env.wait_cycles(4 * 900 + 2000);
      moderation_record(1, 2, 1, mark, event_cycle, event_count, message_cycle);
      $display("msix_mod_threshold: T 4, %0d writebacks, %0d messages", event_cycle.size(),
               message_cycle.size());
      moderation_compare(1, 1, "threshold 4", event_cycle, event_count, message_cycle);
      if (hep_check::ok(message_cycle.size() == 1 && event_cycle.size() == 4,
                        "one message for four single writebacks at threshold 4"))
        target("msix_mod_threshold_4_delay",
               real'(longint'(message_cycle[0]) - longint'(event_cycle[3])), "cycles",
               real'(MESSAGE_SLACK + EVENT_SLACK),
               message_cycle[0] <= event_cycle[3] + MESSAGE_SLACK + EVENT_SLACK);
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // Events while the vector is masked set its PBA bit, and the unmask sends
    // exactly one message
    task msix_mod_mask();
      int mark;
      int count;
      longint unsigned unmask_at;
      bit [63:0] pba;
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      moderation_ring(1, 16);
      moderation_set(1, 1, 5, 0);
      env.wait_cycles(2000);

      env.mmio_write(1, 20'h01000 + 20'(16 * 1) + 8, {31'h0, 1'b1, 16'hC0DE, 8'd1, 8'd1});
      env.flush_writes();
      mark = env.host.writes.size();
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 1500;
      for (int i = 0; i < 5; i++) void'(env.send_frame(0, moderation_frame(1)));
      env.wait_cycles(5 * 1600 + 20 * 450);
      hep_check::equal(messages_to(env.model.msix_address[1][1], 0), 0, "messages while masked");
      env.mmio_read(1, 20'h01800, pba);
      hep_check::equal(pba[1], 1, "PBA bit of vector 1 after events while masked");

      unmask_at = env.vif.cycle;
      env.mmio_write(1, 20'h01000 + 20'(16 * 1) + 8, {31'h0, 1'b0, 16'hC0DE, 8'd1, 8'd1});
      env.flush_writes();
      env.wait_cycles(3 * 5 * 450);
      count = messages_to(env.model.msix_address[1][1], 0);
      $display("msix_mod_mask: %0d messages after the unmask", count);
      target("msix_mod_mask_messages", real'(count), "messages", 1.0, count == 1);
      env.mmio_read(1, 20'h01800, pba);
      hep_check::equal(pba[1], 0, "PBA bit of vector 1 after the unmask");
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // VF 1 and VF 2 each open a 20 us window, then VF 1 gets an FLR. VF 2's
    // message keeps its window, VF 1's moderation is cleared.
    task msix_mod_flr();
      int interval = 20;
      longint unsigned writeback[3];
      longint unsigned message[3];
      longint unsigned ready_cycle;
      longint signed delay;
      bit ready;
      int mark;
      int slot2;
      int found;
      bit [63:0] value;

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      moderation_ring(1, 16);
      moderation_ring(2, 16);
      moderation_set(1, 1, interval, 0);
      moderation_set(2, 1, interval, 0);
      env.wait_cycles(2000);

      // One frame each, then VF 1's FLR inside both windows
      mark = env.host.writes.size();
      void'(env.send_frame(0, moderation_frame(1)));
      void'(env.send_frame(0, moderation_frame(2)));
      wait_write_in(env.board.ring_slot_phys(2, env.model.rx_ring[4], 0), 16, mark, 20000, slot2);
      if (!hep_check::ok(slot2 >= 0, "no writeback of VF 2")) return;
      writeback[0] = env.host.writes[slot2].cycle;
      env.wait_cycles(2000);
      env.vf_flr(1);
      env.monitor.silent_from[1] = env.vif.cycle + QUIESCE_BOUND;
      env.wait_vf_ready(1, 20000, ready_cycle, ready);
      hep_check::ok(ready, "VF 1 reset did not end");
      env.monitor.silent_from.delete(1);
      wait_write_in(env.model.msix_address[2][1], 4, slot2, 30 * 450, found);
      if (hep_check::ok(found >= 0, "no message of VF 2 after the FLR of VF 1")) begin
        message[0] = env.host.writes[found].cycle;
        delay = longint'(message[0]) - longint'(writeback[0]);
        $display("msix_mod_flr: VF 2 message %0d cycles after its writeback across the FLR of VF 1",
                 delay);
        hep_check::ok(delay >= interval * 450 - EVENT_SLACK &&
                      delay <= (interval + 1) * 450 + 32 + EVENT_SLACK + MESSAGE_SLACK,
                      $sformatf("VF 2 message %0d cycles after its writeback", delay));
      end
      hep_check::equal(messages_to(env.msix_address(1, 1), 0), 0,
                       "messages of VF 1 after its writeback and FLR");

      // VF 1's register is clear and VF 2's kept
      env.mmio_read(1, moderation_offset(1, 1), value);
      hep_check::equal(value[23:0], 0, "IRQ_MOD of VF 1 after its FLR");
      env.mmio_read(2, moderation_offset(2, 1), value);
      hep_check::equal(value[23:0], interval, "IRQ_MOD of VF 2 after the FLR of VF 1");

      // VF 1 again without moderation: its message follows at once. VF 2
      // still waits its interval.
      env.model.rx_ring[2].used.delete();
      vf_up_again(1);
      lone_frame(1, 2, 0, 1, writeback[1], message[1]);
      delay = longint'(message[1]) - longint'(writeback[1]);
      $display("msix_mod_flr: VF 1 message %0d cycles after its writeback once reset", delay);
      hep_check::ok(message[1] > 0 && delay <= EVENT_SLACK + MESSAGE_SLACK,
                    $sformatf("VF 1 message %0d cycles after its writeback once reset", delay));
      lone_frame(2, 4, 1, 1, writeback[2], message[2]);
      delay = longint'(message[2]) - longint'(writeback[2]);
      $display("msix_mod_flr: VF 2 message %0d cycles after its second writeback", delay);
      hep_check::ok(message[2] > 0 && delay >= interval * 450 - EVENT_SLACK &&
                    delay <= (interval + 1) * 450 + 32 + EVENT_SLACK + MESSAGE_SLACK,
                    $sformatf("VF 2 message %0d cycles after its second writeback", delay));
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // After an FLR: command, MSI-X and the RX ring of pair 2f, tables kept
    task vf_up_again(int f);
      env.enable_function(f);
      env.msix_setup(f, 1);
      rx_ring_up(f, 2 * f, 0, 8, 16, pair_ring_iova(2 * f, 0), pair_buffer_iova(2 * f, 0), 2048);
      env.wait_cycles(2000);
    endtask
