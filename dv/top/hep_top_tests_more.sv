// =============================================================================
// hep_top_tests_more.sv : reset, invalidation, mailbox and rate tests
// =============================================================================

    // Test bounds, not design limits
    localparam int QUIESCE_BOUND  = 1000;
    localparam int VERDICT_BOUND  = 1000;

    // Specified limits
    localparam int RECORD_BOUND   = 512;
    localparam int FLR_BOUND      = 2048;

    task run_more(string name, output bit known);
      known = 1;
      case (name)
        "vf_flr_reads":               vf_flr_reads();
        "vf_enable_clear":            vf_enable_clear();
        "hot_reset":                  hot_reset();
        "invalidate_pinned":          invalidate_pinned();
        "invalidate_large_page":      invalidate_large_page();
        "invalidate_range_unrelated": invalidate_range_unrelated();
        "walk_poisoned":              walk_poisoned();
        "flow_reset_queued":          flow_reset_queued();
        "mailbox":                    mailbox();
        "snapshot_under_traffic":     snapshot_under_traffic();
        "rx_overflow":                rx_overflow();
        "rx_one_ring_rate":           rx_one_ring_rate();
        "tx_jumbo_rings":             tx_jumbo_rings();
        "rx_jumbo_cold":              rx_jumbo_cold();
        "classify_rate_acl_drop":     classify_rate_acl_drop();
        default:                      known = 0;
      endcase
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    // A missed target fails the test
    function void measure(string name, real value, string unit, real target, bit met);
      $display("measure: %s %0.1f %s target %0.1f", name, value, unit, target);
      void'(hep_check::ok(met, $sformatf("target missed: %s %0.1f %s against %0.1f", name, value,
                                         unit, target)));
    endfunction

    function bit [63:0] phys_of(int f, bit [63:0] iova);
      walk_result_t result = hep_page_table::walk(env.host, env.tables[f].root,
                                                  env.tables[f].levels, iova, ACCESS_READ,
                                                  env.model.page_1g_enable);
      return result.phys;
    endfunction

    function int messages_to(bit [63:0] address, longint unsigned from_order);
      int count = 0;
      foreach (env.host.writes[i])
        if (env.host.writes[i].link_order >= from_order && env.host.writes[i].address == address)
          count++;
      return count;
    endfunction

    // Last write in the record from index first on that touches [start, start + bytes)
    function int last_write_in(bit [63:0] start, longint unsigned bytes, int first);
      for (int i = env.host.writes.size() - 1; i >= first; i--) begin
        bit [63:0] stop = env.host.writes[i].address + env.host.writes[i].bytes.size();
        if (start < stop && env.host.writes[i].address < start + bytes) return i;
      end
      return -1;
    endfunction

    function int first_write_in(bit [63:0] start, longint unsigned bytes, int first);
      for (int i = first; i < env.host.writes.size(); i++) begin
        bit [63:0] stop = env.host.writes[i].address + env.host.writes[i].bytes.size();
        if (start < stop && env.host.writes[i].address < start + bytes) return i;
      end
      return -1;
    endfunction

    task wait_write_in(bit [63:0] start, longint unsigned bytes, int first, int timeout,
                       output int index);
      longint unsigned begin_cycle = env.vif.cycle;
      index = first_write_in(start, bytes, first);
      while (index < 0 && env.vif.cycle < begin_cycle + timeout) begin
        env.wait_cycles(1);
        index = first_write_in(start, bytes, first);
      end
    endtask

    // Waits until the host write record has not grown for quiet cycles
    task wait_writes_settle(int quiet, int timeout);
      longint unsigned start = env.vif.cycle;
      longint unsigned last_change = env.vif.cycle;
      int seen = env.host.writes.size();
      while (env.vif.cycle < last_change + quiet && env.vif.cycle < start + timeout) begin
        env.wait_cycles(16);
        if (env.host.writes.size() != seen) begin
          seen = env.host.writes.size();
          last_change = env.vif.cycle;
        end
      end
    endtask

    // Queue pair registers through the PF view
    task expect_ring_reset(int q, bit tx, string what);
      bit [19:0] block = 20'h20000 + 20'(64 * q) + (tx ? 20'h20 : 20'h0);
      expect_register(0, block + 20'h08, 0, 64'h100, {what, ": enable"});
      expect_register(0, block + 20'h10, 0, 64'hFFF, {what, ": HEAD"});
      expect_register(0, block + 20'h18, 0, 64'hFFF, {what, ": TAIL"});
    endtask

    task expect_msix_reset(int f, int vector, string what);
      expect_register(f, 20'h01000 + 20'(16 * vector), 0, '1, {what, ": message address"});
      expect_register(f, 20'h01008 + 20'(16 * vector), 64'h1_0000_0000, 64'h1_FFFF_FFFF,
                      {what, ": message data and mask"});
    endtask

    // Used descriptors already compared are left out of later checks
    function void retire_checked();
      foreach (env.model.rx_ring[q]) begin
        env.model.rx_ring[q].used.delete();
        env.model.tx_ring[q].used.delete();
      end
    endfunction

    // Frames that the design dropped under RX overflow instead of delivering are
    // found from the writebacks of descriptors first onwards, and the model's
    // delivery into the ring is redone without them
    task settle_overflow(int q, int first, hep_outcome group[$], output int overflowed);
      hep_ring_model ring = env.model.rx_ring[q];
      int f = env.model.qmap_func[q];
      int local_queue = env.model.qmap_local[q];
      bit delivered[int];
      overflowed = 0;

      for (int k = 0; k < group.size(); k++) begin
        int index = (first + k) % ring.size();
        bit [63:0] slot = env.board.ring_slot_phys(f, ring, index);
        bit [63:0] buffer;
        bit [63:0] pages[$];
        byte unsigned bytes[$];
        int length;
        hep_fault fault;
        if (slot == 0 || !env.host.read8(slot + 11)[0] || env.host.read8(slot + 10) != 0) continue;
        buffer = env.host.read64(slot);
        length = int'({env.host.read8(slot + 9), env.host.read8(slot + 8)});
        fault = env.model.translate_range(f, buffer, length, ACCESS_WRITE, pages);
        if (fault != null) continue;
        for (int i = 0; i < length; i++) begin
          int page = int'(((buffer & 64'hFFF) + i) >> 12);
          bytes.push_back(env.host.read8((pages[page] & ~64'hFFF) | ((buffer + i) & 64'hFFF)));
        end
        for (int g = 0; g < group.size(); g++)
          if (!delivered.exists(g) && group[g].frame.same_bytes(bytes)) begin
            delivered[g] = 1;
            break;
          end
      end

      foreach (group[g]) begin
        hep_outcome outcome = group[g];
        if (outcome.index >= 0) begin
          ring.used.delete(outcome.index);
          ring.used_count--;
        end
        if (env.model.counters[f][outcome.counter] > 0) env.model.counters[f][outcome.counter]--;
      end
      ring.next = first;
      foreach (group[g]) begin
        hep_outcome outcome = group[g];
        if (delivered.exists(g)) begin
          env.model.deliver(outcome, f, local_queue);
        end else begin
          outcome.kind = OUT_DROP;
          outcome.counter = CNT_DROP_OVERFLOW;
          outcome.pair = -1;
          outcome.index = -1;
          outcome.writeback = 0;
          overflowed++;
        end
        env.model.count(f, outcome.counter);
      end
    endtask

    // Sends frames and keeps those that the model delivers
    function void send_group(int port, hep_frame frames[$], ref hep_outcome group[$]);
      foreach (frames[i]) begin
        hep_outcome outcome = env.send_frame(port, frames[i]);
        if (outcome.kind == OUT_DELIVER) group.push_back(outcome);
      end
    endfunction

    // Descriptors of a TX ring with frames of a fixed pattern in fresh read-only pages
    task tx_ring_fill(int f, int q, bit [63:0] ring_base, bit [63:0] buffers, int count,
                      int length, int first = 0);
      for (int i = first; i < first + count; i++) begin
        bit [63:0] buffer = buffers + 64'(i) * 16384;
        bit [63:0] phys = env.tables[f].map_buffer(buffer, length, 1, 0);
        for (int b = 0; b < length; b++) env.host.write8(phys + b, 8'(b * 3 + i + f));
        env.write_descriptor(f, ring_base, i, buffer, length);
      end
    endtask

    // =========================================================================
    // vf_flr_reads
    // =========================================================================

    // FLR of one VF with reads held by the host, then of another whose reads
    // time out and whose completions arrive late
    task vf_flr_reads();
      int tx_pair = 6;
      int rx_pair = 7;
      int other_pair = 8;
      bit [63:0] tx_base;
      bit [63:0] rx_base;
      bit [63:0] value;
      bit [63:0] unexpected_before;
      longint unsigned last_read;
      int traffic = 60;

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      vf_up(3);

      // Other VF: deliveries on port 0 throughout
      env.instance_map(0, 20, 2);
      env.default_action(2, ACT_DELIVER, 0);
      rx_ring_up(2, other_pair, 0, 8, 200, ring_iova, buffer_iova, 2048);

      // VF 1: TX data reads and RX descriptor reads held by the host
      tx_base = env.ring_memory(1, ring_iova + 64'h1_0000, 4);
      env.queue_assign(tx_pair, 1, 0);
      env.ring_setup(tx_pair, 1, tx_base, 4, 1, 1);
      tx_ring_fill(1, tx_pair, tx_base, buffer_iova + 64'h100_0000, 4, 9000);
      for (int i = 0; i < 4; i++)
        env.responder.hold_range(phys_of(1, buffer_iova + 64'h100_0000 + 64'(i) * 16384) & ~64'hFFF,
                                 3 * 4096);
      rx_base = env.ring_memory(1, ring_iova + 64'h2_0000, 4);
      env.queue_assign(rx_pair, 1, 1);
      env.ring_setup(rx_pair, 0, rx_base, 4, 1, 1);
      for (int i = 0; i < 8; i++) begin
        void'(env.tables[1].map_buffer(buffer_iova + 64'h200_0000 + 64'(i) * 4096, 2048));
        env.write_descriptor(1, rx_base, i, buffer_iova + 64'h200_0000 + 64'(i) * 4096, 2048);
      end
      env.responder.hold_range(phys_of(1, ring_iova + 64'h2_0000), 256);
      env.wait_cycles(2000);
      env.mmio_read(0, 20'h90008, value);
      unexpected_before = value[47:32];

      env.ring_tail(tx_pair, 1, 4);
      env.ring_tail(rx_pair, 0, 8);
      // Walks of the TX buffers take a read per level, so data reads start late
      for (int i = 0; i < 20000 && env.responder.held_count() < 4; i += 16) env.wait_cycles(16);
      hep_check::ok(env.responder.held_count() >= 2,
                    $sformatf("only %0d reads of VF 1 held before its FLR", env.responder.held_count()));

      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 150;
      for (int i = 0; i < traffic; i++)
        void'(env.send_frame(0, hep_frame::udp4(200 + 20 * i, 20, $urandom, $urandom, 5, 6)));
      env.wait_cycles(2000);

      // FLR with the reads still held
      $display("vf_flr_reads: FLR of VF 1 at cycle %0d with %0d reads held", env.vif.cycle,
               env.responder.held_count());
      env.vf_flr(1);
      env.monitor.silent_from[1] = env.vif.cycle + QUIESCE_BOUND;
      env.model.abort_used(env.model.tx_ring[tx_pair], 1);
      env.model.abort_used(env.model.rx_ring[rx_pair], 1);
      env.wait_cycles(1500);
      begin
        bit [2:0] status;
        env.mmio_read_raw(env.bar_address(1, 20'h0), 8, value, status);
        hep_check::equal(status, 3'b001, "VF 1 BAR read while its reads are outstanding");
      end

      // Completions after the reset: discarded, not unexpected
      env.responder.release_holds();
      while (env.responder.pending_for(1) > 0 || env.rc.queued_completions() > 0)
        env.wait_cycles(1);
      last_read = env.rc.completion_done.exists(1) ? env.rc.completion_done[1] : env.vif.cycle;
      $display("vf_flr_reads: last completion of VF 1 at cycle %0d", last_read);
      flr_wait(1, last_read, "vf_flr_reads_completed");
      flr_state_check(1, tx_pair, rx_pair);
      env.mmio_read(0, 20'h90008, value);
      hep_check::equal(value[47:32], unexpected_before,
                       "unexpected completions after completions that came during the FLR");

      // VF 3: the reads time out during the reset and their completions come late
      env.mmio_write(0, 20'h90000, 3000);
      tx_base = env.ring_memory(3, ring_iova + 64'h1_0000, 4);
      env.queue_assign(tx_pair + 10, 3, 0);
      env.ring_setup(tx_pair + 10, 1, tx_base, 4, 1, 1);
      tx_ring_fill(3, tx_pair + 10, tx_base, buffer_iova + 64'h100_0000, 2, 9000);
      for (int i = 0; i < 2; i++)
        env.responder.hold_range(phys_of(3, buffer_iova + 64'h100_0000 + 64'(i) * 16384) & ~64'hFFF,
                                 3 * 4096);
      env.ring_tail(tx_pair + 10, 1, 2);
      for (int i = 0; i < 20000 && env.responder.held_count() < 2; i += 16) env.wait_cycles(16);
      hep_check::ok(env.responder.held_count() >= 1, "no read of VF 3 held before its FLR");

      // The block may reuse a tag once it has timed out, so the monitor frees it then
      fork
        while (env.responder.held_count() > 0) begin
          foreach (env.responder.pending[tag])
            if (env.responder.held(env.responder.pending[tag].request) &&
                env.responder.pending[tag].request.cycle + 3000 <= env.vif.cycle + 50)
              env.monitor.release_tag(tag);
          env.wait_cycles(1);
        end
      join_none
      env.vf_flr(3);
      env.monitor.silent_from[3] = env.vif.cycle + QUIESCE_BOUND;
      env.model.abort_used(env.model.tx_ring[tx_pair + 10], 3);
      last_read = 0;
      foreach (env.monitor.read_log[i])
        if (env.monitor.read_log[i].requester_id[7:0] == 3 && env.monitor.read_log[i].cycle > last_read)
          last_read = env.monitor.read_log[i].cycle;
      flr_wait(3, last_read + 3000, "vf_flr_reads_timed_out");

      // Late completions once nothing else is outstanding
      env.wait_quiet(60000);
      begin
        longint unsigned sent_before = env.rc.completions_sent.exists(3) ? env.rc.completions_sent[3] : 0;
        longint unsigned late;
        env.cfg_write(0, 12'h104, '1);
        env.responder.release_holds();
        while (env.responder.pending_for(3) > 0 || env.rc.queued_completions() > 0)
          env.wait_cycles(1);
        env.wait_cycles(200);
        late = env.rc.completions_sent[3] - sent_before;
        hep_check::ok(late > 0, "no late completion sent for VF 3");
        env.mmio_read(0, 20'h90008, value);
        hep_check::equal(value[47:32] - unexpected_before, late,
                         "unexpected completions counted for the late completions");
        env.cfg_expect(0, 12'h104, 32'h0001_0000, 32'h0001_0000,
                       "AER unexpected completion status");
      end

      env.check_all();
    endtask

    // Waits for the end of a VF reset and compares it with the bound after step 3
    task flr_wait(int f, longint unsigned step3_end, string name);
      longint unsigned start = env.vif.cycle;
      longint unsigned previous = start;
      longint unsigned attempt = start;
      bit ready = 0;
      while (!ready && env.vif.cycle < start + 60000) begin
        bit [63:0] data;
        bit [2:0] status;
        previous = attempt;
        attempt = env.vif.cycle;
        env.mmio_read_raw(env.bar_address(f, 20'h0), 8, data, status);
        ready = status == 3'b000 && data[6:0] == f;
        if (status == 3'b000 && !ready)
          hep_check::fail($sformatf("VF_ID of VF %0d reads %0h", f, data));
      end
      if (!hep_check::ok(ready, $sformatf("VF %0d still in reset after 60,000 cycles", f))) return;

      // The reset ended between the last refused read and the first answered one
      begin
        longint signed after = longint'(attempt) - longint'(step3_end);
        longint unsigned poll = attempt - previous;
        hep_check::ok(after <= FLR_BOUND + longint'(poll),
                      $sformatf("VF %0d reset ended %0d cycles after step 3, polled every %0d",
                                f, after, poll));
        $display("measure: %s %0d cycles target %0d", name, after, FLR_BOUND);
        if (after > FLR_BOUND + longint'(poll))
          $display("target missed: %s %0d cycles against %0d", name, after, FLR_BOUND);
      end
    endtask

    task flr_state_check(int f, int tx_pair, int rx_pair);
      expect_ring_reset(tx_pair, 1, $sformatf("TX ring of pair %0d after FLR", tx_pair));
      expect_ring_reset(rx_pair, 0, $sformatf("RX ring of pair %0d after FLR", rx_pair));
      expect_register(0, 20'h24000 + 20'(8 * tx_pair), 64'h1_0000 | f, 64'h1_07FF,
                      "QMAP survives the VF reset");
      expect_register(0, 20'h10000 + 20'(16 * f), env.tables[f].root, 64'h000F_FFFF_FFFF_F000,
                      "XL_ROOT survives the VF reset");
      expect_msix_reset(f, 1, $sformatf("VF %0d MSI-X vector 1 after FLR", f));
      env.cfg_expect(f, 12'h004, 0, 32'h0000_0006, "VF command after FLR");
      env.cfg_expect(f, 12'h080, 0, 32'hC000_0000, "VF MSI-X Enable and Function Mask after FLR");
      env.cfg_expect(f, 12'h048, 0, 32'h0000_8000, "Initiate FLR reads 0");
    endtask

    // =========================================================================
    // vf_enable_clear
    // =========================================================================

    task vf_enable_clear();
      flow_key_t keys[5];
      bit [2:0] status;
      bit [31:0] data;
      bit [63:0] value;

      bring_up(4);
      env.fault_queue_setup();
      for (int f = 1; f <= 4; f++) begin
        vf_up(f);
        env.instance_map(0, 10 + f, f);
        env.default_action(f, ACT_DELIVER, 0);
        rx_ring_up(f, 10 + f, 0, 5, 16, ring_iova, buffer_iova, 2048);
        keys[f] = udp_key(f, 32'h0A00_0100 + f, 32'h0A00_0200, 16'd77, 16'd88);
        env.flow_command(f, keys[f], ACT_FORWARD, 0, FLOW_OP_INSERT, 16'(16'h0E00 + f));
        env.mmio_write(0, 20'h08000 + 20'(128 * f), 64'hFEED_0000 + f);
        env.mmio_write(0, 20'h08040 + 20'(128 * f), 1);
        env.mmio_write(f, 20'h00120, 64'hBEEF_0000 + f);
        env.mmio_write(f, 20'h00140, 2);
      end
      env.wait_cycles(3000);

      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 100;
      for (int i = 0; i < 32; i++) begin
        int f = 1 + i % 4;
        if (i % 8 < 4)
          void'(env.send_frame(0, hep_frame::udp4(100 + 10 * i, 10 + f, $urandom, $urandom, 1, 2)));
        else
          void'(env.send_frame(0, hep_frame::udp4(100 + 10 * i, 10 + f, 32'h0A00_0100 + f,
                                                  32'h0A00_0200, 16'd77, 16'd88)));
      end
      env.wait_quiet(60000);
      env.check_all();
      retire_checked();
      env.board.messages_from = env.monitor.link_order;

      // Clear VF Enable, keep VF MSE
      env.cfg_write(0, 12'h158, 32'h0000_0018, 4'b0001);
      env.cfg_request(0, 2, 12'h000, 0, 4'hF, data, status);
      hep_check::equal(status, 3'b001, "CfgRd0 to VF 2 with VF Enable clear");
      env.mmio_read_raw(env.bar_address(2, 20'h0), 8, value, status);
      hep_check::equal(status, 3'b001, "MRd to VF 2 with VF Enable clear");
      for (int f = 1; f <= 4; f++)
        void'(env.send_frame(0, hep_frame::udp4(120, 10 + f, $urandom, $urandom, 1, 2)));
      env.wait_quiet(20000, 4000);

      // Enable again and look at every VF
      env.cfg_write(0, 12'h158, 32'h0000_0019, 4'b0001);
      for (int f = 1; f <= 4; f++) begin
        string what = $sformatf("VF %0d after VF Enable clear", f);
        expect_ring_reset(10 + f, 0, what);
        expect_register(0, 20'h24000 + 20'(8 * (10 + f)), 64'h1_0000 | f, 64'h1_07FF,
                        {what, ": QMAP"});
        env.cfg_expect(f, 12'h004, 0, 32'h0000_0006, {what, ": command"});
        env.cfg_expect(f, 12'h080, 0, 32'hC000_0000, {what, ": MSI-X control"});
        expect_msix_reset(f, 1, what);
        for (int w = 0; w < 4; w++) begin
          expect_register(0, 20'h08000 + 20'(128 * f + 8 * w), 0, '1, {what, ": PF_MSG"});
          expect_register(0, 20'h08020 + 20'(128 * f + 8 * w), 0, '1, {what, ": VF_MSG"});
        end
        expect_register(0, 20'h08040 + 20'(128 * f), 0, 64'h3, {what, ": MBX_CTRL"});
        expect_register(f, 20'h00240, 0, 64'h8000_0000_0000_0000, {what, ": FC_RESULT"});
      end
      expect_register(0, 20'h00020, 0, 64'hF, "MBX_PENDING after VF Enable clear");

      // Flow entries are gone: the frame takes the default action, whose ring is off
      env.enable_function(1);
      void'(env.send_frame(0, hep_frame::udp4(140, 11, 32'h0A00_0101, 32'h0A00_0200, 16'd77,
                                              16'd88)));
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // =========================================================================
    // hot_reset
    // =========================================================================

    task hot_reset();
      int q = 3;
      int tx_pair = 4;
      bit [63:0] tx_base;
      hep_tlp request;
      hep_tlp completion;
      hep_frame sent_tx[$];
      longint unsigned pulse_cycle;
      int received_before[NUM_PORTS];
      int tag;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      env.mmio_write(0, 20'h00010, 64'h0123_4567_89AB_CDEF);
      rx_ring_up(1, q, 0, 5, 0, ring_iova, buffer_iova, 0);
      for (int i = 0; i < 24; i++) begin
        void'(env.tables[1].map_buffer(buffer_iova + 64'(i) * 16384, MAX_FRAME_BYTES));
        env.write_descriptor(1, ring_iova, i, buffer_iova + 64'(i) * 16384, MAX_FRAME_BYTES);
      end
      env.ring_tail(q, 0, 24);
      env.mmio_write(0, 20'h98000 + 20'(8 * 1), 1);
      tx_base = env.ring_memory(1, ring_iova + 64'h1_0000, 4);
      env.queue_assign(tx_pair, 1, 1);
      env.ring_setup(tx_pair, 1, tx_base, 4, 1, 1);
      tx_ring_fill(1, tx_pair, tx_base, buffer_iova + 64'h100_0000, 6, 9000);

      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 4; i++)
        void'(env.send_frame(0, hep_frame::udp4(300, 100, $urandom, $urandom, 1, 2)));
      env.wait_quiet(30000);
      env.check_all();

      // DMA in both directions in flight at the pulse, MAC RX idle
      for (int p = 0; p < NUM_PORTS; p++) received_before[p] = env.mac_tx[p].received.size();
      for (int i = 0; i < 8; i++)
        void'(env.send_frame(0, hep_frame::udp4(9000, 100, $urandom, $urandom, 1, 2)));
      env.ring_tail(tx_pair, 1, 6);
      foreach (env.model.tx_ring[tx_pair].used[i])
        if (env.model.tx_ring[tx_pair].used[i].frame != null)
          sent_tx.push_back(env.model.tx_ring[tx_pair].used[i].frame);
      env.wait_mac_idle(200);

      // Pulse, and a CfgRd0 presented in the next cycle. Host completions are
      // held meanwhile, so that none is queued ahead of it.
      env.responder.hold_all = 1;
      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      @(negedge env.vif.clk);
      env.vif.pcie_hot_reset = 1;
      pulse_cycle = env.vif.cycle;
      $display("hot_reset: pulse at cycle %0d", pulse_cycle);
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
      fork
        begin
          int low = 0;
          repeat (200) begin
            if (env.vif.pcie_rx_ready !== 1'b1) low++;
            env.wait_cycles(1);
          end
          $display("hot_reset: pcie_rx_ready low in %0d of the 200 cycles after the pulse", low);
        end
      join_none
      env.model.reset_all();
      env.model.forget_history();
      env.model.reset_window_all(pulse_cycle - 3, 0);
      env.cfg_complete(request, env.completion_timeout, completion);
      $display("hot_reset: CfgRd0 served by its copy arriving %0d cycles after the pulse",
               env.cfg_arrival - longint'(pulse_cycle));
      if (hep_check::ok(completion != null && completion.status == 3'b000 &&
                        completion.data.size() == 4,
                        "CfgRd0 in the first cycle after hot reset not completed with SC"))
        hep_check::equal({completion.data[3], completion.data[2], completion.data[1],
                          completion.data[0]}, 32'h0100_ABCD,
                         "vendor and device ID read in the first cycle after hot reset");
      env.wait_cycles(6000);
      env.board.messages_from = env.monitor.link_order;

      // Frames sent around the pulse are whole TX frames of the ring
      for (int r = received_before[1]; r < env.mac_tx[1].received.size(); r++) begin
        bit found = 0;
        foreach (sent_tx[i]) if (sent_tx[i].same_bytes(env.mac_tx[1].received[r].bytes)) found = 1;
        hep_check::ok(found, "port 1 sent a frame around the hot reset that is no TX frame");
      end
      hep_check::equal(env.mac_tx[0].received.size(), received_before[0],
                       "frames on port 0 around the hot reset");
      env.mac_tx[0].received.delete();
      env.mac_tx[1].received.delete();

      // Configuration space at its reset values, bus number cleared
      hot_reset_config_check();

      // Registers after enumeration, counters cleared
      env.enumerate(2);
      env.enable_function(0);
      expect_register(0, 20'h00010, 0, '1, "SCRATCH after hot reset");
      expect_register(0, 20'h24000 + 20'(8 * q), 0, '1, "QMAP after hot reset");
      expect_register(0, 20'h20008 + 20'(64 * q), 0, '1, "RX_CTRL after hot reset");
      expect_register(0, 20'h10000 + 20'(16 * 1), 0, '1, "XL_ROOT after hot reset");
      expect_register(0, 20'h30000, 0, '1, "FQ_BASE after hot reset");
      expect_register(0, 20'h50000 + 20'(8 * 100), 0, '1, "instance map after hot reset");
      expect_register(0, 20'h98008, 0, '1, "TX_PORT after hot reset");
      expect_register(0, 20'h90000, 45000, 64'hFFFF_FFFF, "CPL_TIMEOUT after hot reset");
      for (int f = 0; f <= 2; f++) begin
        longint unsigned values[NUM_COUNTERS];
        bit done;
        env.snapshot(f, values, done);
        for (int c = 0; c < NUM_COUNTERS; c++)
          hep_check::equal(values[c], 0, $sformatf("counter %s of row %0d after hot reset",
                                                   counter_e'(c), f));
      end

      // Traffic after the reset
      env.fault_queue_setup();
      env.tables[1] = null;
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      rx_ring_up(1, q, 0, 5, 8, ring_iova + 64'h4_0000, buffer_iova + 64'h400_0000, 2048);
      env.wait_cycles(2000);
      for (int i = 0; i < 8; i++)
        void'(env.send_frame(0, hep_frame::udp4(200 + 100 * i, 100, $urandom, $urandom, 1, 2)));
      env.wait_quiet(30000);
      env.check_all();
    endtask

    // Reads before any CfgWr0, so completions carry bus 0
    task hot_reset_config_check();
      bit [11:0] offsets[8] = '{12'h004, 12'h010, 12'h014, 12'h048, 12'h080, 12'h158, 12'h160,
                                12'h174};
      bit [31:0] expected[8] = '{0, 32'h0000_0004, 0, 0, 0, 0, 0, 32'h0000_0004};
      bit [31:0] masks[8] = '{32'h0000_0007, '1, '1, 32'h0000_00EF, 32'hC000_0000,
                              32'h0000_0009, 32'h0000_FFFF, '1};
      foreach (offsets[i]) begin
        hep_tlp completion;
        int tag = env.rc.allocate_tag();
        env.rc.send(hep_tlp::config_request(0, 0, {env.bus, 8'h00}, offsets[i], 0, 4'hF,
                                            env.rc.requester_id, 8'(tag)));
        env.rc.wait_completion(tag, env.completion_timeout, completion);
        if (!hep_check::ok(completion != null && completion.status == 3'b000 &&
                           completion.data.size() == 4,
                           $sformatf("CfgRd0 of %03h after hot reset", offsets[i])))
          continue;
        hep_check::equal(completion.completer_id, 16'h0000,
                         $sformatf("completer ID after hot reset, offset %03h", offsets[i]));
        hep_check::equal({completion.data[3], completion.data[2], completion.data[1],
                          completion.data[0]} & masks[i], expected[i] & masks[i],
                         $sformatf("PF config %03h after hot reset", offsets[i]));
      end
      begin
        bit [31:0] data;
        bit [2:0] status;
        env.cfg_request(0, 1, 12'h000, 0, 4'hF, data, status);
        hep_check::equal(status, 3'b001, "CfgRd0 to VF 1 after hot reset");
      end
    endtask

    // =========================================================================
    // invalidate_pinned
    // =========================================================================

    task invalidate_pinned();
      int q = 5;
      bit [63:0] buffer = 64'h0000_0000_0300_0000;
      bit [63:0] old_phys;
      bit [63:0] new_page;
      bit [63:0] record;
      bit [31:0] cookie = 32'hC0DE_0001;
      hep_outcome outcome;
      int mark;
      int trigger;
      int last_old;
      int record_index;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      rx_ring_up(1, q, 0, 4, 0, ring_iova, buffer_iova, 0);
      old_phys = env.tables[1].map_buffer(buffer, 3 * 4096);
      record = env.host.alloc(4096, 4096, 1);
      env.write_descriptor(1, ring_iova, 0, buffer, MAX_FRAME_BYTES);
      env.write_descriptor(1, ring_iova, 1, buffer, MAX_FRAME_BYTES);
      env.write_descriptor(1, ring_iova, 2, buffer + 4096, 2048);
      env.ring_tail(q, 0, 3);
      env.wait_cycles(2000);

      // Warm the IOTLB with the three pages, then retire that descriptor
      void'(env.send_frame(0, hep_frame::udp4(9000, 100, $urandom, $urandom, 1, 2)));
      env.wait_quiet(30000);
      env.check_all();
      env.model.rx_ring[q].used.delete(0);

      // The frame under test, and the command once its writes to page 1 have begun
      env.invalidate(1, 0, buffer + 4096, 0, cookie, record, 0);
      mark = env.host.writes.size();
      outcome = env.send_frame(0, hep_frame::udp4(9000, 100, $urandom, $urandom, 1, 2));
      wait_write_in(old_phys + 4096, 4096, mark, 20000, trigger);
      if (!hep_check::ok(trigger >= 0, "no write to page 1 of the 9 KB frame")) return;
      new_page = env.host.alloc(4096);
      env.tables[1].map(buffer + 4096, new_page, PAGE_4K);
      env.mmio_write(0, 20'h18018, record);
      env.wait_record(record, cookie, 20000, record_index);
      if (record_index < 0) return;

      // Record after the last write under the old page, and none under it afterwards
      last_old = last_write_in(old_phys + 4096, 4096, mark);
      hep_check::ok(last_old < record_index,
                    $sformatf("completion record (write %0d) before the last write %0d under the invalidated page",
                              record_index, last_old));
      hep_check::equal(last_write_in(old_phys + 4096, 4096, record_index + 1), -1,
                       "writes under the invalidated page after its record");
      $display("invalidate_pinned: %0d writes under page 1 after the trigger",
               last_old - trigger);
      begin
        longint signed latency = longint'(env.host.writes[record_index].cycle) -
                                 longint'(env.host.writes[last_old].cycle);
        hep_check::ok(latency <= RECORD_BOUND,
                      $sformatf("record %0d cycles after the last pinned write", latency));
        measure("invalidate_pinned_latency", real'(latency), "cycles", RECORD_BOUND,
                latency <= RECORD_BOUND);
      end

      // The next frame into page 1 lands in the new page
      outcome = env.send_frame(0, hep_frame::udp4(1500, 100, $urandom, $urandom, 1, 2));
      hep_check::equal(outcome.phys[0] & ~64'hFFF, new_page, "model uses the new page");
      env.wait_quiet(30000);
      env.check_all();
    endtask

    // =========================================================================
    // invalidate_large_page
    // =========================================================================

    task invalidate_large_page();
      int q = 5;
      bit [63:0] large_iova = 64'h0000_0000_0080_0000;
      bit [63:0] large_phys;
      bit [63:0] page = large_iova + 64'h5000;
      bit [63:0] other = large_iova + 64'h9000;
      bit [63:0] new_page;
      bit [63:0] record;
      bit [31:0] cookie = 32'hC0DE_0005;
      hep_outcome outcome;
      int record_index;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      rx_ring_up(1, q, 0, 4, 0, ring_iova, buffer_iova, 0);
      large_phys = env.host.alloc(64'h20_0000, 64'h20_0000);
      env.tables[1].map(large_iova, large_phys, PAGE_2M);
      record = env.host.alloc(4096, 4096, 1);
      env.write_descriptor(1, ring_iova, 0, page, 2048);
      env.write_descriptor(1, ring_iova, 1, other, 2048);
      env.write_descriptor(1, ring_iova, 2, page, 2048);
      env.write_descriptor(1, ring_iova, 3, other + 2048, 2048);
      env.ring_tail(q, 0, 4);
      env.wait_cycles(2000);

      // Frames through the 2 MB leaf
      void'(env.send_frame(0, hep_frame::udp4(1000, 100, $urandom, $urandom, 1, 2)));
      void'(env.send_frame(0, hep_frame::udp4(1000, 100, $urandom, $urandom, 1, 2)));
      env.wait_quiet(30000);
      env.check_all();

      // Split the leaf into 4 KB pages, move one, invalidate that page
      new_page = env.host.alloc(4096);
      for (int i = 0; i < 512; i++)
        env.tables[1].map(large_iova + 64'(i) * 4096, large_phys + 64'(i) * 4096, PAGE_4K);
      env.tables[1].map(page, new_page, PAGE_4K);
      env.invalidate(1, 0, page, 0, cookie, record);
      env.wait_record(record, cookie, 20000, record_index);
      if (record_index < 0) return;

      outcome = env.send_frame(0, hep_frame::udp4(1200, 100, $urandom, $urandom, 1, 2));
      hep_check::equal(outcome.phys[0] & ~64'hFFF, new_page, "model uses the new page");
      void'(env.send_frame(0, hep_frame::udp4(1200, 100, $urandom, $urandom, 1, 2)));
      env.wait_quiet(30000);
      hep_check::equal(last_write_in(large_phys + 64'h5000, 4096, record_index + 1), -1,
                       "writes under the old 4 KB page after the record");
      env.check_all();
    endtask

    // =========================================================================
    // invalidate_range_unrelated
    // =========================================================================

    task invalidate_range_unrelated();
      flow_key_t near_key = udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd2000);
      flow_key_t range_key = udp_key(1, 32'h0A00_0003, 32'h0A00_0004, 16'd3000, 16'd4000);
      bit [63:0] range_iova = 64'h0000_0000_0400_0000;
      bit [63:0] range_phys;
      bit [63:0] record;
      bit [63:0] tx_base;
      bit [31:0] cookie = 32'hC0DE_0010;
      int unrelated = 60;
      int overflowed;
      hep_outcome group[$];
      int mark;
      int trigger;
      int record_index;
      int last_range;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.enable_function(2);
      env.instance_map(0, 100, 1);
      env.instance_map(1, 200, 2);
      env.default_action(1, ACT_DROP);
      env.default_action(2, ACT_FORWARD);
      env.flow_command(1, near_key, ACT_DELIVER, 0, FLOW_OP_INSERT, 16'h0001);
      env.flow_command(1, range_key, ACT_DELIVER, 1, FLOW_OP_INSERT, 16'h0002);
      rx_ring_up(1, 5, 0, 7, unrelated, ring_iova, buffer_iova, 2048);
      rx_ring_up(1, 6, 1, 4, 0, ring_iova + 64'h1_0000, buffer_iova, 0);
      range_phys = env.tables[1].map_buffer(range_iova, 3 * 4096);
      env.write_descriptor(1, ring_iova + 64'h1_0000, 0, range_iova, MAX_FRAME_BYTES);
      env.ring_tail(6, 0, 1);
      record = env.host.alloc(4096, 4096, 1);

      // VF 1 TX on port 0 held back by a stalled port and forwarded traffic
      tx_base = env.ring_memory(1, ring_iova + 64'h2_0000, 4);
      env.queue_assign(7, 1, 2);
      env.ring_setup(7, 1, tx_base, 4, 1, 1);
      tx_ring_fill(1, 7, tx_base, buffer_iova + 64'h100_0000, 2, 9000);
      env.wait_cycles(2000);
      env.mac_tx[0].ready_percent = 0;
      env.ring_tail(7, 1, 2);
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 10; i++)
        void'(env.send_frame(1, hep_frame::udp4(1000, 200, $urandom, $urandom, 7, 8)));

      // Unrelated deliveries, with one 9 KB frame into the range among them
      env.invalidate(1, 1, range_iova, 3 * 4096, cookie, record, 0);
      mark = env.host.writes.size();
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < unrelated; i++) begin
        hep_outcome outcome = env.send_frame(0, hep_frame::udp4(1500, 100, 32'h0A00_0001,
                                                                32'h0A00_0002, 16'd1000, 16'd2000));
        if (outcome.kind == OUT_DELIVER) group.push_back(outcome);
        if (i == 10)
          void'(env.send_frame(0, hep_frame::udp4(9000, 100, 32'h0A00_0003, 32'h0A00_0004,
                                                  16'd3000, 16'd4000)));
      end
      wait_write_in(range_phys, 3 * 4096, mark, 30000, trigger);
      if (!hep_check::ok(trigger >= 0, "no write into the range")) return;
      env.mmio_write(0, 20'h18018, record);
      env.wait_record(record, cookie, 30000, record_index);

      if (record_index >= 0) begin
        int unrelated_between = 0;
        longint signed latency;
        last_range = last_write_in(range_phys, 3 * 4096, mark);
        for (int i = trigger; i < record_index; i++)
          if (!(env.host.writes[i].address >= range_phys &&
                env.host.writes[i].address < range_phys + 3 * 4096))
            unrelated_between++;
        hep_check::ok(last_range < record_index,
                      "completion record before the last write into the range");
        latency = longint'(env.host.writes[record_index].cycle) -
                  longint'(env.host.writes[last_range].cycle);
        hep_check::ok(latency <= RECORD_BOUND,
                      $sformatf("range record %0d cycles after the last write into the range",
                                latency));
        $display("invalidate_range_unrelated: %0d other writes between the command and its record, TX frames sent so far %0d",
                 unrelated_between, env.mac_tx[0].received.size());
        measure("invalidate_range_unrelated_latency", real'(latency), "cycles", RECORD_BOUND,
                latency <= RECORD_BOUND);
      end

      // The stalled port may cost unrelated frames their buffer space
      env.wait_mac_idle(3000);
      env.mac_tx[0].ready_percent = 100;
      wait_writes_settle(3000, 80000);
      settle_overflow(5, 0, group, overflowed);
      $display("invalidate_range_unrelated: %0d of %0d unrelated frames dropped under RX overflow",
               overflowed, unrelated);
      env.wait_quiet(80000, 2000);
      env.check_all();
    endtask

    // =========================================================================
    // walk_poisoned
    // =========================================================================

    task walk_poisoned();
      int q = 9;
      bit [63:0] buffers[6] = '{64'h0000_0040_0000_0000, 64'h0000_0000_8000_0000,
                                64'h0000_0000_2000_0000, 64'h0000_0000_2020_0000,
                                64'h0000_0000_2040_0000, 64'h0000_0000_0020_0000};
      int levels[5] = '{3, 2, 1, 1, 2};
      inject_kind_e kinds[5] = '{INJECT_POISON, INJECT_POISON, INJECT_POISON, INJECT_UR, INJECT_CA};

      bring_up(2);
      env.fault_queue_setup();
      env.msix_setup(0, 0);
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      rx_ring_up(1, q, 0, 4, 0, ring_iova, buffer_iova, 0);
      foreach (buffers[i]) begin
        void'(env.tables[1].map_buffer(buffers[i], 2048));
        env.write_descriptor(1, ring_iova, i, buffers[i], 2048);
      end
      env.write_descriptor(1, ring_iova, 6, buffers[5] + 2048, 2048);
      foreach (kinds[i])
        env.host.inject(env.tables[1].entry_address(buffers[i], levels[i], 0), 8, kinds[i]);
      env.ring_tail(q, 0, 7);
      env.wait_cycles(3000);

      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 1500;
      for (int i = 0; i < 7; i++) begin
        hep_outcome outcome = env.send_frame(0, hep_frame::udp4(300, 100, $urandom, $urandom, 1, 2));
        if (i < 5) begin
          hep_check::equal(outcome.counter, CNT_DROP_READ_ERROR, "model drop reason of a failed walk");
          hep_check::ok(outcome.fault != null && outcome.fault.reason == XL_READ_ERROR,
                        "model fault record reason 4");
        end
      end
      env.wait_quiet(60000, 3000);
      env.check_all();
      hep_check::ok(env.responder.injected_count[INJECT_POISON] > 0,
                    "no poisoned walk completion was sent");
    endtask

    // =========================================================================
    // flow_reset_queued
    // =========================================================================

    task flow_reset_queued();
      bit [63:0] status;
      bit [63:0] words[5];
      longint unsigned ready_cycle;
      bit ready;

      bring_up(2);
      env.enable_function(1);
      env.enable_function(2);
      env.instance_map(0, 10, 1);
      env.instance_map(0, 30, 2);
      env.instance_map(1, 20, 2);
      env.default_action(1, ACT_DROP);
      env.default_action(2, ACT_DROP);

      // Lookups of VF 2 on both ports while the commands queue, so that no
      // frame meets VF 1 in reset
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 600; i++) begin
        void'(env.send_frame(0, hep_frame::udp4(60, 30, $urandom, $urandom, 9, 9)));
        void'(env.send_frame(1, hep_frame::udp4(60, 20, $urandom, $urandom, 9, 9)));
      end
      env.wait_cycles(300);

      // Eight PF inserts for VF 2, six VF 1 inserts behind them, then the FLR
      env.flow_queue(0, udp_key(2, 32'h0B00_0000, 32'h0B00_1000, 16'd5, 16'd6), ACT_FORWARD, 0,
                     FLOW_OP_INSERT, 16'h2000);
      for (int i = 1; i < 8; i++) begin
        env.mmio_write(0, 20'h40010, 64'h0B00_0000 + i);
        env.mmio_write(0, 20'h40030, ((16'h2000 + i) << 16) | FLOW_OP_INSERT);
      end
      env.flow_queue(1, udp_key(1, 32'h0C00_0000, 32'h0C00_1000, 16'd5, 16'd6), ACT_FORWARD, 0,
                     FLOW_OP_INSERT, 16'h1000);
      for (int i = 1; i < 6; i++) begin
        env.mmio_write(1, 20'h00210, 64'h0C00_0000 + i);
        env.mmio_write(1, 20'h00230, ((16'h1000 + i) << 16) | FLOW_OP_INSERT);
      end
      env.vf_flr(1);
      env.mmio_read(0, 20'h40038, status);
      $display("flow_reset_queued: %0d free command slots after VF 1's FLR was accepted", status[4:0]);
      env.wait_vf_ready(1, 20000, ready_cycle, ready);
      hep_check::ok(ready, "VF 1 still in reset");
      env.enable_function(1);

      // No result of VF 1 survives, PF results come in order
      env.flow_results_expect(1, "VF 1 window after its FLR");
      env.flow_results_expect(0, "PF window");
      env.wait_mac_idle(2000);
      expect_register(1, 20'h00238, 16, 64'h0000_FFFF_0000_001F,
                      "VF 1 FC_STATUS after the FLR, no discards");

      // No entry of VF 1 survives, PF entries for VF 2 hit
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[1].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 20;
      env.mac_rx[1].gap_cycles = 20;
      for (int i = 0; i < 8; i++) begin
        if (i < 6)
          void'(env.send_frame(0, hep_frame::udp4(100, 10, 32'h0C00_0000 + i, 32'h0C00_1000, 5, 6)));
        void'(env.send_frame(1, hep_frame::udp4(100, 20, 32'h0B00_0000 + i, 32'h0B00_1000, 5, 6)));
      end
      env.wait_quiet(40000);
      env.check_all();
    endtask

    // =========================================================================
    // mailbox
    // =========================================================================

    task mailbox_expect(int f, string what);
      for (int w = 0; w < 4; w++) begin
        expect_register(0, 20'h08000 + 20'(128 * f + 8 * w), env.model.pf_message[f][w], '1,
                        $sformatf("%s: PF_MSG[%0d] from the PF", what, w));
        expect_register(f, 20'h00100 + 20'(8 * w), env.model.pf_message[f][w], '1,
                        $sformatf("%s: PF_MSG[%0d] from the VF", what, w));
        expect_register(0, 20'h08020 + 20'(128 * f + 8 * w), env.model.vf_message[f][w], '1,
                        $sformatf("%s: VF_MSG[%0d] from the PF", what, w));
        expect_register(f, 20'h00120 + 20'(8 * w), env.model.vf_message[f][w], '1,
                        $sformatf("%s: VF_MSG[%0d] from the VF", what, w));
      end
      mailbox_control_expect(f, what);
    endtask

    task mailbox_control_expect(int f, string what);
      bit [1:0] control = {env.model.vf_to_pf_pending[f], env.model.pf_to_vf_pending[f]};
      expect_register(0, 20'h08040 + 20'(128 * f), control, 64'h3, {what, ": MBX_CTRL from the PF"});
      expect_register(f, 20'h00140, control, 64'h3, {what, ": MBX_CTRL from the VF"});
    endtask

    function bit [63:0] pending_expected();
      bit [63:0] pending = 0;
      for (int f = 1; f <= NUM_VF; f++) pending[f - 1] = env.model.vf_to_pf_pending[f];
      return pending;
    endfunction

    task mailbox();
      bit [63:0] pf_vector = env.msix_address(0, 1);
      bit [63:0] vf_vector[3];
      longint unsigned mark;
      longint unsigned ready_cycle;
      bit ready;

      bring_up(2);
      env.msix_setup(0, 1);
      for (int f = 1; f <= 2; f++) begin
        env.enable_function(f);
        env.msix_setup(f, 0);
        vf_vector[f] = env.msix_address(f, 0);
      end
      mailbox_expect(1, "VF 1 at start");

      // PF to VF 1: message, pending bit and VF vector 0
      mark = env.monitor.link_order;
      for (int w = 0; w < 4; w++) env.mmio_write(0, 20'h08080 + 20'(8 * w), 64'h1111_0000_0000_0000 + w);
      env.mmio_write(1, 20'h00100, 64'hDEAD);
      env.mmio_write(0, 20'h080C0, 1);
      env.wait_cycles(600);
      mailbox_expect(1, "VF 1 after a PF message");
      hep_check::equal(messages_to(vf_vector[1], mark), 1, "VF 1 vector 0 messages after PF_TO_VF set");
      hep_check::equal(messages_to(pf_vector, mark), 0, "PF vector 1 messages after PF_TO_VF set");

      // Writes of 0 change nothing, the VF clears with a 1
      env.mmio_write(1, 20'h00140, 0);
      env.mmio_write(0, 20'h080C0, 0);
      mailbox_control_expect(1, "VF 1 after writes of 0");
      env.mmio_write(1, 20'h00140, 1);
      mailbox_control_expect(1, "VF 1 after the VF cleared PF_TO_VF");

      // VF 1 and VF 2 to the PF
      mark = env.monitor.link_order;
      for (int w = 0; w < 4; w++) env.mmio_write(1, 20'h00120 + 20'(8 * w), 64'h2222_0000_0000_0000 + w);
      env.mmio_write(0, 20'h080A0, 64'hDEAD);
      env.mmio_write(1, 20'h00140, 2);
      env.wait_cycles(600);
      mailbox_expect(1, "VF 1 after a VF message");
      expect_register(0, 20'h00020, pending_expected(), 64'hFFFF_FFFF_FFFF_FFFF, "MBX_PENDING with VF 1");
      hep_check::equal(messages_to(pf_vector, mark), 1, "PF vector 1 messages after VF 1 set VF_TO_PF");
      mark = env.monitor.link_order;
      env.mmio_write(2, 20'h00120, 64'h3333);
      env.mmio_write(2, 20'h00140, 2);
      env.wait_cycles(600);
      expect_register(0, 20'h00020, pending_expected(), '1, "MBX_PENDING with VF 1 and VF 2");
      hep_check::equal(messages_to(pf_vector, mark), 1, "PF vector 1 messages after VF 2 set VF_TO_PF");
      env.mmio_write(0, 20'h08040 + 20'(128 * 1), 2);
      mailbox_control_expect(1, "VF 1 after the PF cleared VF_TO_PF");
      expect_register(0, 20'h00020, pending_expected(), '1, "MBX_PENDING after the PF cleared VF 1");

      // A masked vector keeps the event in its PBA bit
      env.mmio_write(1, 20'h01008, {31'h0, 1'b1, 16'hC0DE, 8'd1, 8'd0});
      mark = env.monitor.link_order;
      env.mmio_write(0, 20'h080C0, 1);
      env.wait_cycles(600);
      hep_check::equal(messages_to(vf_vector[1], mark), 0, "VF 1 vector 0 messages while masked");
      expect_register(1, 20'h01800, 1, 64'h1, "VF 1 PBA bit 0 while masked");
      env.mmio_write(1, 20'h01008, {32'h0, 16'hC0DE, 8'd1, 8'd0});
      env.wait_cycles(600);
      hep_check::equal(messages_to(vf_vector[1], mark), 1, "VF 1 vector 0 messages after unmask");
      expect_register(1, 20'h01800, 0, 64'h1, "VF 1 PBA bit 0 after unmask");
      void'(env.board.check_messages());

      // FLR of VF 2 clears both directions
      env.mmio_write(0, 20'h08100, 64'h4444);
      env.mmio_write(0, 20'h08140, 1);
      env.wait_cycles(600);
      void'(env.board.check_messages());
      env.board.messages_from = env.monitor.link_order;
      env.vf_flr(2);
      env.wait_vf_ready(2, 20000, ready_cycle, ready);
      hep_check::ok(ready, "VF 2 still in reset");
      mailbox_expect(2, "VF 2 after FLR");
      mailbox_expect(1, "VF 1 after the FLR of VF 2");
      expect_register(0, 20'h00020, pending_expected(), '1, "MBX_PENDING after the FLR of VF 2");
      void'(env.board.check_messages());
    endtask

    // =========================================================================
    // snapshot_under_traffic
    // =========================================================================

    // Counts of row f from frames whose last beat came at or before cycle
    function void counts_by(int f, longint unsigned cycle, output longint unsigned counts[NUM_COUNTERS]);
      foreach (counts[c]) counts[c] = 0;
      foreach (env.model.outcomes[i]) begin
        hep_outcome outcome = env.model.outcomes[i];
        longint unsigned last_beat;
        if (outcome.frame == null || outcome.func != f || outcome.frame.sof_cycle == 0) continue;
        last_beat = outcome.frame.sof_cycle + (outcome.frame.length() + BEAT_BYTES - 1) / BEAT_BYTES - 1;
        if (last_beat <= cycle) counts[outcome.counter]++;
      end
    endfunction

    task snapshot_timed(int f, output longint unsigned values[NUM_COUNTERS],
                        output longint unsigned request, output longint unsigned done_cycle,
                        output bit done);
      bit [63:0] status;
      done = 0;
      request = env.vif.cycle;
      env.mmio_write(0, 20'h80000, f);
      for (int tries = 0; tries < 64 && !done; tries++) begin
        env.mmio_read(0, 20'h80008, status);
        done = status[0] && status[14:8] == f;
      end
      done_cycle = env.vif.cycle;
      hep_check::ok(done, $sformatf("snapshot of row %0d never done", f));
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        bit [63:0] value;
        env.mmio_read(0, 20'h80100 + 20'(8 * c), value);
        values[c] = value[47:0];
      end
    endtask

    task snapshot_under_traffic();
      int frames = 3000;
      bit [63:0] value[5];
      bit [63:0] mask[5];
      longint unsigned previous[NUM_COUNTERS];
      int taken = 0;

      void'($value$plusargs("FRAMES=%d", frames));
      bring_up(2);
      env.enable_function(1);
      env.enable_function(2);
      env.instance_map(0, 10, 1);
      env.instance_map(1, 20, 2);
      env.default_action(1, ACT_DROP);
      env.default_action(2, ACT_FORWARD);
      env.flow_command(1, udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 1, 1), ACT_DROP, 0,
                       FLOW_OP_INSERT, 16'h0001);
      foreach (value[i]) begin
        value[i] = 0;
        mask[i] = 0;
      end
      value[0] = {16'd53, 16'h0, 8'h0, 8'd17, 8'h0, 1'b0, 7'd1};
      mask[0]  = {16'hFFFF, 16'h0, 8'h0, 8'hFF, 8'h0, 1'b0, 7'h7F};
      env.acl_commit(0, value, mask, ACT_DROP);
      foreach (previous[c]) previous[c] = 0;

      // Row 1 counts flow, ACL and malformed drops in a fixed rotation on port 0
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < frames; i++) begin
        case (i % 3)
          0: void'(env.send_frame(0, hep_frame::udp4(60, 10, 32'h0A00_0001, 32'h0A00_0002, 1, 1)));
          1: void'(env.send_frame(0, hep_frame::udp4(60, 10, $urandom, $urandom, 9, 53)));
          default: void'(env.send_frame(0, malformed_frame(10)));
        endcase
        void'(env.send_frame(1, hep_frame::udp4(60, 20, $urandom, $urandom, 9, 9)));
      end

      while (env.mac_rx[0].busy()) begin
        longint unsigned values[NUM_COUNTERS];
        longint unsigned lower[NUM_COUNTERS];
        longint unsigned upper[NUM_COUNTERS];
        longint unsigned request;
        longint unsigned done_cycle;
        bit done;
        snapshot_timed(1, values, request, done_cycle, done);
        if (!done) break;
        taken++;
        counts_by(1, (request > VERDICT_BOUND) ? request - VERDICT_BOUND : 0, lower);
        counts_by(1, done_cycle, upper);
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          hep_check::ok(values[c] >= lower[c] && values[c] <= upper[c],
                        $sformatf("snapshot %0d counter %s %0d outside %0d to %0d", taken,
                                  counter_e'(c), values[c], lower[c], upper[c]));
          hep_check::ok(values[c] >= previous[c],
                        $sformatf("snapshot %0d counter %s fell from %0d to %0d", taken,
                                  counter_e'(c), previous[c], values[c]));
          previous[c] = values[c];
        end
        hep_check::ok(values[CNT_DROP_FLOW] >= values[CNT_DROP_ACL] &&
                      values[CNT_DROP_ACL] >= values[CNT_DROP_MALFORMED] &&
                      values[CNT_DROP_MALFORMED] + 1 >= values[CNT_DROP_FLOW],
                      $sformatf("snapshot %0d not one instant: flow %0d ACL %0d malformed %0d",
                                taken, values[CNT_DROP_FLOW], values[CNT_DROP_ACL],
                                values[CNT_DROP_MALFORMED]));

        // A second request replaces one in progress
        if (taken == 2) begin
          bit [63:0] status;
          env.mmio_write(0, 20'h80000, 2);
          snapshot_timed(1, values, request, done_cycle, done);
          env.mmio_read(0, 20'h80008, status);
          hep_check::equal(status[14:8], 1, "snapshot function after a replaced request");
          hep_check::equal(values[CNT_RX_FORWARDED], 0, "replaced snapshot holds row 1, not row 2");
        end
      end
      hep_check::ok(taken >= 3, $sformatf("only %0d snapshots during the traffic", taken));
      $display("snapshot_under_traffic: %0d snapshots during the traffic", taken);
      env.wait_quiet(60000, 2000);
      env.check_all();
    endtask

    // =========================================================================
    // rx_overflow
    // =========================================================================

    // Delivery is stalled by holding every host read and starving posted credits
    task stall_delivery(bit on);
      env.responder.hold_all = on;
      env.credits.starve(CREDIT_PH, on);
    endtask

    task rx_overflow();
      hep_outcome first_group[$];
      hep_outcome capped_group[$];
      hep_outcome other_group[$];
      hep_frame frames[$];
      bit [63:0] status;
      int overflowed;
      int capped_overflow;
      int other_overflow;
      int capped_first;
      int count = 120;

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      env.instance_map(0, 10, 1);
      env.instance_map(0, 20, 2);
      env.default_action(1, ACT_DELIVER, 0);
      env.default_action(2, ACT_DELIVER, 0);
      rx_ring_up(1, 3, 0, 8, 0, ring_iova, buffer_iova, 0);
      rx_ring_up(2, 4, 0, 8, 0, ring_iova, buffer_iova, 0);
      for (int i = 0; i < 160; i++) begin
        for (int f = 1; f <= 2; f++) begin
          void'(env.tables[f].map_buffer(buffer_iova + 64'(i) * 4096, 2048));
          env.write_descriptor(f, ring_iova, i, buffer_iova + 64'(i) * 4096, 2048);
        end
      end

      // More than the packet buffer holds, with nothing leaving it
      stall_delivery(1);
      env.ring_tail(3, 0, count);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < count; i++) frames.push_back(hep_frame::udp4(1024, 10, $urandom, $urandom, 1, 2));
      send_group(0, frames, first_group);
      env.wait_mac_idle(1000);
      env.mmio_read(0, 20'hA0400, status);
      $display("rx_overflow: %0d blocks in use with delivery stalled", status[8:0]);
      hep_check::ok(status[8:0] <= 256, "PB_STATUS above 256 blocks");
      stall_delivery(0);
      wait_writes_settle(3000, 60000);
      settle_overflow(3, 0, first_group, overflowed);
      hep_check::ok(overflowed > 0, "no RX overflow with 480 blocks offered to 256");
      $display("rx_overflow: %0d of %0d frames dropped under RX overflow", overflowed, count);
      env.wait_quiet(40000);
      env.check_all();

      // PB_CAP of VF 1 limits VF 1 alone
      capped_first = env.model.rx_ring[3].next;
      env.mmio_write(0, 20'hA0000 + 20'(8 * 1), 16);
      stall_delivery(1);
      env.ring_tail(3, 0, count + 30);
      env.ring_tail(4, 0, 24);
      for (int i = 0; i < 30; i++) begin
        hep_frame capped = hep_frame::udp4(1024, 10, $urandom, $urandom, 1, 2);
        hep_outcome outcome = env.send_frame(0, capped);
        if (outcome.kind == OUT_DELIVER) capped_group.push_back(outcome);
        if (i < 24) begin
          hep_frame other = hep_frame::udp4(1024, 20, $urandom, $urandom, 1, 2);
          outcome = env.send_frame(0, other);
          if (outcome.kind == OUT_DELIVER) other_group.push_back(outcome);
        end
      end
      env.wait_mac_idle(1000);
      env.mmio_read(0, 20'hA0400, status);
      $display("rx_overflow: %0d blocks in use with VF 1 capped at 16", status[8:0]);
      stall_delivery(0);
      wait_writes_settle(3000, 60000);
      settle_overflow(3, capped_first, capped_group, capped_overflow);
      settle_overflow(4, 0, other_group, other_overflow);
      hep_check::ok(capped_overflow > 0, "VF 1 over its PB_CAP saw no RX overflow");
      hep_check::equal(other_overflow, 0, "RX overflow drops of VF 2 with VF 1 capped");
      $display("rx_overflow: VF 1 lost %0d of 30, VF 2 lost %0d of 24", capped_overflow,
               other_overflow);
      env.wait_quiet(40000);
      env.check_all();
    endtask

    // =========================================================================
    // rx_one_ring_rate
    // =========================================================================

    // One miss in twenty: a fresh page every twentieth frame, the others in
    // pages that warm-up frames have already translated
    task rx_one_ring_rate();
      int frames = 400;
      int q = 5;
      int hot_pages;
      int hot_slot = 0;
      int cold_page = 0;
      int index = 0;
      int first;
      int overflowed;
      hep_outcome group[$];
      hep_frame traffic[$];
      bit [63:0] hot_base = buffer_iova + 64'h100_0000;
      bit [63:0] cold_base = buffer_iova + 64'h800_0000;
      longint unsigned first_sof;
      longint unsigned last_sof;
      real offered;
      real delivered;

      void'($value$plusargs("FRAMES=%d", frames));
      hot_pages = (frames - frames / 20 + 14) / 15;
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      rx_ring_up(1, q, 0, 12, 0, ring_iova, buffer_iova, 0);

      // Warm-up frames into slot 0 of every hot page
      for (int p = 0; p < hot_pages; p++) begin
        void'(env.tables[1].map_buffer(hot_base + 64'(p) * 4096, 4096));
        env.write_descriptor(1, ring_iova, index++, hot_base + 64'(p) * 4096, 256);
      end
      for (int i = 0; i < frames; i++) begin
        bit [63:0] buffer;
        if (i % 20 == 19) begin
          buffer = cold_base + 64'(cold_page++) * 4096;
          void'(env.tables[1].map_buffer(buffer, 4096));
        end else begin
          buffer = hot_base + 64'(hot_slot % hot_pages) * 4096 + 64'(1 + hot_slot / hot_pages) * 256;
          hot_slot++;
        end
        env.write_descriptor(1, ring_iova, index++, buffer, 256);
      end
      env.ring_tail(q, 0, hot_pages);
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 100;
      for (int p = 0; p < hot_pages; p++)
        void'(env.send_frame(0, hep_frame::udp4(252, 100, $urandom, $urandom, 1, 2)));
      env.wait_quiet(60000);
      env.check_all();

      // Line rate into the ring
      first = env.model.rx_ring[q].next;
      env.ring_tail(q, 0, index);
      env.wait_cycles(3000);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < frames; i++) traffic.push_back(hep_frame::udp4(252, 100, $urandom, $urandom, 1, 2));
      send_group(0, traffic, group);
      env.wait_mac_idle(500);
      wait_writes_settle(3000, 100000);
      settle_overflow(q, first, group, overflowed);
      env.wait_quiet(60000);
      env.check_all();

      first_sof = traffic[0].sof_cycle;
      last_sof = traffic[frames - 1].sof_cycle;
      offered = real'(frames - 1) * 450.0 / real'(last_sof - first_sof);
      delivered = offered * real'(frames - overflowed) / real'(frames);
      $display("rx_one_ring_rate: offered %0.2f Mpps, %0d of %0d frames dropped under RX overflow",
               offered, overflowed, frames);
      // Line rate of 256-byte frames is 45.29 Mpps, so the offered rate is
      // compared with it to within the driver's whole-cycle starts
      measure("rx_one_ring_rate", delivered, "Mpps", 45.3, overflowed == 0 && offered >= 45.2);
    endtask

    // =========================================================================
    // tx_jumbo_rings
    // =========================================================================

    task tx_jumbo_rings();
      int per_ring = 6;
      int pairs[4] = '{20, 21, 22, 23};
      int owners[4] = '{1, 1, 2, 2};
      bit [63:0] bases[4];
      longint unsigned start;
      longint unsigned finish = 0;
      int total = 0;

      void'($value$plusargs("FRAMES=%d", per_ring));
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      env.mmio_write(0, 20'h98000 + 20'(8 * 2), 1);
      foreach (pairs[r]) begin
        int f = owners[r];
        bases[r] = env.ring_memory(f, ring_iova + 64'(r) * 64'h1_0000, 5);
        env.queue_assign(pairs[r], f, r % 2);
        env.ring_setup(pairs[r], 1, bases[r], 5, 1, 1);
        tx_ring_fill(f, pairs[r], bases[r], buffer_iova + 64'(r) * 64'h100_0000, per_ring, 9000);
      end
      env.wait_cycles(2000);

      start = env.vif.cycle;
      foreach (pairs[r]) env.ring_tail(pairs[r], 1, per_ring);
      env.wait_quiet(300000, 2000);
      for (int p = 0; p < NUM_PORTS; p++) begin
        total += env.mac_tx[p].received.size();
        foreach (env.mac_tx[p].received[i])
          if (env.mac_tx[p].received[i].done_cycle > finish) finish = env.mac_tx[p].received[i].done_cycle;
      end
      env.check_all();
      $display("tx_jumbo_rings: %0d frames of 9,000 bytes in %0d cycles, %0.1f Gb/s over both ports",
               total, finish - start, real'(total) * 9000.0 * 8.0 * 0.45 / real'(finish - start));
      measure("tx_jumbo_rings", real'(total), "frames", real'(4 * per_ring), total == 4 * per_ring);
    endtask

    // =========================================================================
    // rx_jumbo_cold
    // =========================================================================

    task rx_jumbo_cold();
      int frames = 40;
      int q = 5;
      int overflowed;
      hep_outcome group[$];
      hep_frame traffic[$];

      void'($value$plusargs("FRAMES=%d", frames));
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);
      rx_ring_up(1, q, 0, 7, 0, ring_iova, buffer_iova, 0);
      for (int i = 0; i < frames; i++) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 16384 + 64'h100;
        void'(env.tables[1].map_buffer(buffer, MAX_FRAME_BYTES));
        env.write_descriptor(1, ring_iova, i, buffer, MAX_FRAME_BYTES);
      end

      // Descriptors posted as the frames start, so no translation is warm
      env.ring_tail(q, 0, frames);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < frames; i++) traffic.push_back(hep_frame::udp4(9000, 100, $urandom, $urandom, 1, 2));
      send_group(0, traffic, group);
      env.wait_mac_idle(500);
      wait_writes_settle(3000, 100000);
      settle_overflow(q, 0, group, overflowed);
      env.wait_quiet(60000);
      env.check_all();
      measure("rx_jumbo_cold_overflow", real'(overflowed), "frames", 0.0, overflowed == 0);
    endtask

    // =========================================================================
    // classify_rate_acl_drop
    // =========================================================================

    task classify_rate_acl_drop();
      int frames = 2000;
      bit [63:0] value[5];
      bit [63:0] mask[5];
      longint unsigned first_sof;
      longint unsigned last_sof;
      longint unsigned command_start;
      longint unsigned command_stop;
      longint unsigned overflow = 0;
      int commands = 0;
      real offered;

      void'($value$plusargs("FRAMES=%d", frames));
      bring_up(2);
      env.enable_function(1);
      env.enable_function(2);
      env.instance_map(0, 10, 1);
      env.instance_map(1, 20, 2);
      env.default_action(1, ACT_FORWARD);
      env.default_action(2, ACT_FORWARD);
      foreach (value[i]) begin
        value[i] = 0;
        mask[i] = 0;
      end
      value[0] = {32'h0, 8'h0, 8'd17, 16'h0};
      mask[0]  = {32'h0, 8'h0, 8'hFF, 16'h0};
      env.acl_commit(5, value, mask, ACT_DROP);

      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < frames; i++)
        for (int p = 0; p < NUM_PORTS; p++)
          void'(env.send_frame(p, hep_frame::udp4(60, (p == 0) ? 10 : 20, $urandom, $urandom,
                                                  16'($urandom), 16'($urandom))));

      // An insert or a delete every 256 cycles, keys that no frame carries
      command_start = env.vif.cycle;
      background_stop = 0;
      fork
        while (!background_stop) begin
          longint unsigned tick = env.vif.cycle;
          env.flow_command(0, udp_key(1, 32'hC000_0000 + commands / 2, 32'h0B00_0000, 7, 7),
                           ACT_FORWARD, 0, (commands % 2 == 0) ? FLOW_OP_INSERT : FLOW_OP_DELETE,
                           16'(commands));
          commands++;
          while (env.vif.cycle < tick + 256) env.wait_cycles(1);
        end
      join_none
      while (env.mac_rx[0].busy() || env.mac_rx[1].busy()) env.wait_cycles(16);
      background_stop = 1;
      command_stop = env.vif.cycle;
      env.wait_quiet(60000, 2000);

      // Frames the design could not take are RX overflow drops, a missed rate
      for (int f = 1; f <= 2; f++) begin
        longint unsigned values[NUM_COUNTERS];
        bit done;
        env.snapshot(f, values, done);
        if (done && values[CNT_DROP_OVERFLOW] <= env.model.counters[f][CNT_DROP_ACL] &&
            values[CNT_DROP_ACL] + values[CNT_DROP_OVERFLOW] == env.model.counters[f][CNT_DROP_ACL]) begin
          env.model.counters[f][CNT_DROP_ACL] -= values[CNT_DROP_OVERFLOW];
          env.model.counters[f][CNT_DROP_OVERFLOW] += values[CNT_DROP_OVERFLOW];
          overflow += values[CNT_DROP_OVERFLOW];
        end
      end
      env.check_all(1);

      first_sof = env.mac_rx[0].sent[0].sof_cycle;
      last_sof = 0;
      for (int p = 0; p < NUM_PORTS; p++)
        foreach (env.mac_rx[p].sent[i]) begin
          if (env.mac_rx[p].sent[i].sof_cycle < first_sof) first_sof = env.mac_rx[p].sent[i].sof_cycle;
          if (env.mac_rx[p].sent[i].sof_cycle > last_sof) last_sof = env.mac_rx[p].sent[i].sof_cycle;
        end
      offered = real'(2 * frames - 1) * 450.0 / real'(last_sof - first_sof + 1);
      $display("classify_rate_acl_drop: offered %0.1f Mpps, %0d of %0d frames dropped under RX overflow, %0d flow commands",
               offered, overflow, 2 * frames, commands);
      measure("classify_rate_acl_drop", offered * real'(2 * frames - overflow) / real'(2 * frames),
              "Mpps", 297.6, overflow == 0 && offered >= 297.5);
      measure("classify_rate_acl_drop_command_period",
              real'(command_stop - command_start) / real'((commands > 0) ? commands : 1), "cycles",
              256.0, commands > 0 && (command_stop - command_start) / commands <= 256 + 16);
    endtask
