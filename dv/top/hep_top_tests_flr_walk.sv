// =============================================================================
// hep_top_tests_flr_walk.sv : VF FLR while its walks wait for table reads
// =============================================================================

    // Test bounds, not design limits
    localparam int WALKS_TABLE_LATENCY = 1000;
    localparam int WALKS_ROOT_RETURN   = 150;
    localparam int WALKS_DELAY_LAST    = 300;
    localparam int WALKS_WAIT          = 20000;
    localparam int WALKS_RETURN_SLACK  = 32;
    localparam int WALKS_PAIR          = 6;
    localparam int WALKS_VLAN          = 300;
    localparam int WALKS_POSTED        = 8;
    localparam int WALKS_BUFFER        = 2048;
    localparam int WALKS_LENGTHS[4]    = '{60, 1500, 400, 1000};

    // Set by the forked FLR write once it has completed, a member because a
    // join_none branch gets a copy of the task's variables in Verilator
    bit              walks_flr_done;

    // Sweep figures
    int              walks_rounds;
    int              walks_delivered;
    longint          walks_worst_record;
    longint          walks_last_tlp;

    task run_flr_walk(string name, output bit known);
      known = 1;
      case (name)
        "vf_flr_walks": vf_flr_walks();
        default:        known = 0;
      endcase
    endtask

    // =========================================================================
    // vf_flr_walks
    // =========================================================================

    // The four frames start WALKS_ROOT_RETURN cycles before the root reads of
    // the buffer walks return, so every FLR of the sweep finds walks waiting
    // for a table read at one level or the other. A round runs the frames,
    // the FLR at its delay and the two invalidations, checks them and brings
    // VF 2 back with one frame on port 1.
    task vf_flr_walks();
      int first = 0;
      int last = WALKS_DELAY_LAST;
      bit [63:0] base;
      bit [63:0] records;

      void'($value$plusargs("DELAY_FIRST=%d", first));
      void'($value$plusargs("DELAY_LAST=%d", last));
      walks_rounds = 0;
      walks_delivered = 0;
      walks_worst_record = 0;
      walks_last_tlp = 0;

      // VF 2 delivers its VLAN on both ports
      bring_up(2);
      env.fault_queue_setup();
      env.enable_function(2);
      env.translation_setup(2, 2);
      env.instance_map(0, WALKS_VLAN, 2);
      env.instance_map(1, WALKS_VLAN, 2);
      env.default_action(2, ACT_DELIVER, 0);
      env.responder.jitter = 0;
      base = env.ring_memory(2, ring_iova, 4);
      env.queue_assign(WALKS_PAIR, 2, 0);
      for (int i = 0; i < WALKS_POSTED; i++)
        void'(env.tables[2].map_buffer(buffer_iova + 64'(i) * 4096, WALKS_BUFFER));
      records = env.host.alloc(4096);

      for (int delay = first; delay <= last && hep_check::errors == 0; delay++)
        walks_round(delay, base, records);

      $display("vf_flr_walks: %0d rounds from delay %0d to %0d in %0d cycles, %0d frames delivered, invalidation records at most %0d cycles after their queueing, last TLP of VF 2 %0d cycles after its FLR",
               walks_rounds, first, last, env.vif.cycle, walks_delivered, walks_worst_record,
               walks_last_tlp);
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    // Index in the read log of the first read of VF 2 from index from that
    // covers address, or -1
    function int walks_read_of(bit [63:0] address, int from);
      for (int i = from; i < env.monitor.read_log.size(); i++) begin
        hep_tlp read = env.monitor.read_log[i];
        bit [63:0] start = read.first_byte();
        if (read.requester_id[7:0] == 2 && start <= address && address < start + read.request_bytes())
          return i;
      end
      return -1;
    endfunction

    task walks_wait_read(bit [63:0] address, int from, output int index);
      longint unsigned start = env.vif.cycle;
      index = walks_read_of(address, from);
      while (index < 0 && env.vif.cycle < start + WALKS_WAIT) begin
        env.wait_cycles(1);
        index = walks_read_of(address, from);
      end
    endtask

    // Frames of the round that show no writeback of status 0 are counted as
    // VF disabled. A frame whose lookup the reset refused may still be
    // written back with status 2 before the queue manager's acknowledge.
    function int walks_settle(bit [63:0] base, int round_writes, int frames, string what);
      hep_ring_model ring = env.model.rx_ring[WALKS_PAIR];
      int delivered = 0;
      int aborted[$];
      foreach (ring.used[index]) begin
        hep_outcome outcome = ring.used[index];
        bit [63:0] slot = phys_of(2, base + 16 * index);
        bit written = last_write_in(slot, 16, round_writes) >= 0 && env.host.read8(slot + 11)[0];
        byte unsigned status = env.host.read8(slot + 10);
        if (written && status == DESC_ST_OK) begin
          delivered++;
          continue;
        end
        if (written)
          hep_check::ok(status == DESC_ST_XLATE && env.host.read8(slot + 8) == 0 &&
                        env.host.read8(slot + 9) == 0,
                        $sformatf("%s: descriptor %0d written back with status %0d for a frame that was not delivered",
                                  what, index, status));
        env.model.counters[2][outcome.counter]--;
        outcome.counter = CNT_DROP_VF_DISABLED;
        outcome.kind = OUT_DROP;
        outcome.pair = -1;
        outcome.index = -1;
        outcome.writeback = 0;
        env.model.count(2, CNT_DROP_VF_DISABLED);
        aborted.push_back(index);
      end
      foreach (aborted[i]) ring.used.delete(aborted[i]);
      ring.used_count -= aborted.size();
      for (int index = frames; index < WALKS_POSTED; index++)
        hep_check::ok(last_write_in(phys_of(2, base + 16 * index), 16, round_writes) < 0,
                      $sformatf("%s: descriptor %0d written back with no frame for it", what, index));
      return delivered;
    endfunction

    // =========================================================================
    // One round
    // =========================================================================

    task walks_round(int delay, bit [63:0] base, bit [63:0] records);
      string what = $sformatf("FLR at delay %0d", delay);
      bit [63:0] ring_phys = phys_of(2, base);
      bit [63:0] root_entry = env.tables[2].entry_address(buffer_iova, 2, 0);
      bit [31:0] cookie = 32'h5A00_0000 + 32'(4 * delay);
      bit [19:0] control = pair_block(WALKS_PAIR) + 20'h08;
      hep_frame frames[$];
      longint unsigned roots[$];
      longint unsigned frames_start;
      longint unsigned flr_arrival;
      longint unsigned queued;
      longint unsigned step3_end;
      longint unsigned cleared;
      longint unsigned start;
      longint unsigned bound_start;
      int round_writes;
      int read_mark;
      int descriptor_read;
      int root_read;
      int index[3];
      int delivered;
      int answered_after = 0;
      bit [63:0] value;

      // Buffer walks from the root behind slow table reads. The page command
      // also drops the cached root entry of the buffers, and the ring page
      // stays cached after the first round.
      foreach (env.tables[2].table_pages[p])
        env.responder.slow_range(env.tables[2].table_pages[p], 4096, WALKS_TABLE_LATENCY);
      round_writes = env.host.writes.size();
      env.invalidate(2, 0, buffer_iova, 0, cookie, records);
      env.wait_record(records, cookie, WALKS_WAIT, index[0]);

      // Ring of 16 with 8 buffers posted
      for (int i = 0; i < WALKS_POSTED; i++)
        env.write_descriptor(2, base, i, buffer_iova + 64'(i) * 4096, WALKS_BUFFER);
      for (int i = WALKS_POSTED; i < 16; i++) begin
        env.host.write64(ring_phys + 16 * i, 0);
        env.host.write64(ring_phys + 16 * i + 8, 0);
      end
      env.ring_setup(WALKS_PAIR, 0, base, 4, 1, 0);
      read_mark = env.monitor.read_log.size();
      env.ring_tail(WALKS_PAIR, 0, WALKS_POSTED);

      // Descriptor read, then the first root read of the buffer walks
      walks_wait_read(ring_phys, read_mark, descriptor_read);
      if (!hep_check::ok(descriptor_read >= 0, {what, ": no descriptor read of VF 2"})) return;
      walks_wait_read(root_entry, descriptor_read + 1, root_read);
      if (!hep_check::ok(root_read >= 0, {what, ": no root read of the buffer walks"})) return;

      // Frames timed so that the root reads return WALKS_ROOT_RETURN cycles
      // after the first one starts
      wait_until(env.monitor.read_log[root_read].cycle + WALKS_TABLE_LATENCY - WALKS_ROOT_RETURN);
      for (int i = 0; i < $size(WALKS_LENGTHS); i++) begin
        hep_frame frame = hep_frame::udp4(WALKS_LENGTHS[i], WALKS_VLAN, 32'h0A00_0000 + 32'(delay),
                                          32'h0B00_0000 + 32'(i), 16'(4000 + i), 16'd4789);
        frames.push_back(frame);
        void'(env.send_frame(0, frame));
      end
      start = env.vif.cycle;
      while (frames[0].sof_cycle == 0 && env.vif.cycle < start + WALKS_WAIT) env.wait_cycles(1);
      frames_start = frames[0].sof_cycle;

      // FLR at the delay, the two invalidations right behind it
      wait_until(frames_start + delay);
      $display("vf_flr_walks: %s, FLR written in cycle %0d", what, env.vif.cycle);
      walks_flr_done = 0;
      fork
        begin
          env.vf_flr(2);
          walks_flr_done = 1;
        end
      join_none
      env.wait_cycles(1);
      env.invalidate(2, 2, 0, 0, cookie + 1, records + 8);
      env.invalidate(2, 0, buffer_iova, 0, cookie + 2, records + 16);
      while (!walks_flr_done || env.rc.send_queue.size() > 0 || env.rc.current != null)
        env.wait_cycles(1);
      queued = env.vif.cycle;
      flr_arrival = env.cfg_arrival;
      env.monitor.silent_from[2] = flr_arrival + QUIESCE_BOUND;
      env.wait_mac_idle(0);

      // Step 3 ends with the last completion of VF 2
      start = env.vif.cycle;
      while ((env.responder.pending_for(2) > 0 || env.rc.queued_completions() > 0) &&
             env.vif.cycle < start + WALKS_WAIT)
        env.wait_cycles(1);
      step3_end = (env.rc.completion_done.exists(2) && env.rc.completion_done[2] > flr_arrival) ?
                  env.rc.completion_done[2] : flr_arrival;
      flr_wait(2, step3_end, "vf_flr_walks");

      // Root reads of the buffer walks against the FLR
      for (int i = descriptor_read + 1; i < env.monitor.read_log.size(); i++) begin
        hep_tlp read = env.monitor.read_log[i];
        if (read.requester_id[7:0] != 2 || !table_read(2, read)) continue;
        if (read.cycle + WALKS_TABLE_LATENCY > flr_arrival) answered_after++;
        if (read.first_byte() <= root_entry && root_entry < read.first_byte() + read.request_bytes())
          roots.push_back(read.cycle + WALKS_TABLE_LATENCY);
      end
      roots.sort();
      hep_check::ok(roots[0] >= frames_start + WALKS_ROOT_RETURN &&
                    roots[$] < frames_start + WALKS_ROOT_RETURN + WALKS_RETURN_SLACK,
                    $sformatf("%s: root reads due from frames + %0d to %0d, outside the planned window",
                              what, longint'(roots[0]) - longint'(frames_start),
                              longint'(roots[$]) - longint'(frames_start)));
      hep_check::ok(answered_after >= 2,
                    $sformatf("%s: %0d table reads of VF 2 due after the FLR", what, answered_after));

      // Both commands complete, within the record bound of the last VF 2 read
      bound_start = (step3_end > queued) ? step3_end : queued;
      env.wait_record(records + 8, cookie + 1, WALKS_WAIT, index[1]);
      env.wait_record(records + 16, cookie + 2, WALKS_WAIT, index[2]);
      for (int c = 1; c < 3; c++) if (index[c] >= 0) begin
        longint after = longint'(env.host.writes[index[c]].cycle) - longint'(bound_start);
        longint written = longint'(env.host.writes[index[c]].cycle) - longint'(queued);
        hep_check::ok(after <= RECORD_BOUND,
                      $sformatf("%s: %s invalidation record %0d cycles after the later of its queueing and the last completion of VF 2",
                                what, (c == 1) ? "whole-function" : "page", after));
        if (written > walks_worst_record) walks_worst_record = written;
      end
      env.mmio_read(0, 20'h18020, value);
      hep_check::equal(value[47:32], 0, {what, ": invalidation commands discarded"});

      // No fault record for lookups that the reset refused
      env.mmio_read(0, 20'h30018, value);
      hep_check::equal(value[11:0], 0, {what, ": FQ_TAIL"});
      env.mmio_read(0, 20'h30020, value);
      hep_check::equal(value, 0, {what, ": FQ_STATUS"});

      // One outcome per frame, and VF 2 in its reset state
      delivered = walks_settle(base, round_writes, frames.size(), what);
      walks_delivered += delivered;
      expect_ring_reset(WALKS_PAIR, 0, {what, ": RX ring of VF 2"});
      env.cfg_expect(2, 12'h004, 0, 32'h0000_0006, {what, ": VF 2 command register"});
      env.cfg_expect(2, 12'h048, 0, 32'h0000_8000, {what, ": Initiate FLR"});
      if (env.monitor.last_request.exists(2) && env.monitor.last_request[2] > flr_arrival &&
          longint'(env.monitor.last_request[2] - flr_arrival) > walks_last_tlp)
        walks_last_tlp = longint'(env.monitor.last_request[2] - flr_arrival);
      $display("vf_flr_walks: %s, arrival at frames + %0d, root reads due at frames + %0d to %0d, %0d table reads due after the FLR, %0d frames delivered",
               what, longint'(flr_arrival) - longint'(frames_start),
               longint'(roots[0]) - longint'(frames_start), longint'(roots[$]) - longint'(frames_start),
               answered_after, delivered);

      // VF 2 back, its round checked, then one frame on port 1
      env.monitor.silent_from.delete(2);
      env.responder.clear_slow();
      env.enable_function(2);
      env.check_all();
      sample_coverage();
      env.model.forget_history();
      env.write_descriptor(2, base, 0, buffer_iova, WALKS_BUFFER);
      env.ring_setup(WALKS_PAIR, 0, base, 4, 1, 0);
      env.ring_tail(WALKS_PAIR, 0, 1);
      void'(env.send_frame(1, hep_frame::udp4(60 + $urandom_range(1440), WALKS_VLAN,
                                              32'h0C00_0000 + 32'(delay), 32'h0D00_0000, 16'd4000,
                                              16'd4789)));
      env.wait_quiet(WALKS_WAIT);
      env.check_all();
      expect_register(0, pair_block(WALKS_PAIR) + 20'h10, 1, 64'hFFF, {what, ": RX_HEAD after VF 2 is back"});
      sample_coverage();
      env.model.forget_history();

      // Ring off for the next round
      busy_clear(control, WALKS_WAIT, what, cleared);
      env.mmio_write(0, control, 4);
      walks_rounds++;
    endtask
