// =============================================================================
// hep_top_tests_withdrawn.sv : reads withdrawn across a short Bus Master Enable clear
// =============================================================================

    // Test bounds, not design limits
    localparam int WITHDRAWN_GAPS      = 11;
    localparam int WITHDRAWN_LEAVE     = 32;
    localparam int WITHDRAWN_PRESENT   = 300;
    localparam int WITHDRAWN_END_WAIT  = 4000;
    localparam int WITHDRAWN_AFTER     = 3000;
    localparam int WITHDRAWN_SETTLE    = 500;
    localparam int WITHDRAWN_QUIET     = 40000;
    localparam int WITHDRAWN_LENGTH    = 200;

    // Pairs and VLANs
    localparam int WITHDRAWN_VF_PAIR   = 3;
    localparam int WITHDRAWN_PF_PAIR   = 5;
    localparam int WITHDRAWN_VF_VLAN   = 100;
    localparam int WITHDRAWN_PF_VLAN   = 200;

    task run_withdrawn(string name, output bit known);
      known = 1;
      case (name)
        "withdrawn_walk":      withdrawn_sweep(0);
        "withdrawn_tx_buffer": withdrawn_sweep(1);
        "withdrawn_rx_desc":   withdrawn_sweep(2);
        default:               known = 0;
      endcase
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    // One gap G per run, each from reset, with a line per G and a summary.
    // The first run has no clear and shows that the read waits at egress.
    task withdrawn_sweep(int client);
      string names[3] = '{"withdrawn_walk", "withdrawn_tx_buffer", "withdrawn_rx_desc"};
      string failed = "";
      string passed = "";
      longint unsigned start = env.vif.cycle;
      for (int gap = -1; gap < WITHDRAWN_GAPS; gap++) begin
        int errors_before = hep_check::errors;
        string seen;
        case (client)
          0:       withdrawn_walk(gap, seen);
          1:       withdrawn_tx_buffer(gap, seen);
          default: withdrawn_rx_desc(gap, seen);
        endcase
        $display("%s: %s %s, %0d errors, %s", names[client],
                 (gap < 0) ? "reference" : $sformatf("G %0d", gap),
                 (hep_check::errors == errors_before) ? "pass" : "FAIL",
                 hep_check::errors - errors_before, seen);
        if (gap < 0) continue;
        if (hep_check::errors == errors_before) passed = {passed, $sformatf(" %0d", gap)};
        else failed = {failed, $sformatf(" %0d", gap)};
      end
      $display("%s: failed at G%s, passed at G%s, %0d cycles", names[client],
               (failed == "") ? " none" : failed, (passed == "") ? " none" : passed,
               env.vif.cycle - start);
    endtask

    // Reset, one non-posted credit of each kind, VF 1 with three-level
    // tables and the fault queue. Completion credits are infinite, and posted
    // and non-posted credits come back within 10 cycles until the host keeps
    // them.
    task withdrawn_restart();
      env.credits.capacity = '{32, 256, 1, 1, 32, 256};
      env.credits.infinite = '{0, 0, 0, 0, 1, 1};
      env.credits.return_delay_min = 1;
      env.credits.return_delay_max = 10;
      bring_up(1);
      env.model.forget_history();
      for (int p = 0; p < NUM_PORTS; p++) env.mac_tx[p].received.delete();
      env.board.messages_from = env.monitor.link_order;
      env.board.faults_from = env.monitor.link_order;
      env.fault_queue_setup();
      vf_up(1, 3);
      env.instance_map(0, WITHDRAWN_VF_VLAN, 1);
      env.default_action(1, ACT_DELIVER, 0);
      env.instance_map(0, WITHDRAWN_PF_VLAN, 0);
      env.default_action(0, ACT_DELIVER, 0);
    endtask

    // Clears Bus Master Enable of f, sets it again gap cycles later, and
    // returns the arrivals of both configuration writes. Both are queued
    // before the first completion is awaited, so the set never waits for it.
    task withdrawn_pulse(int f, int gap, output longint unsigned cleared,
                         output longint unsigned set_again);
      hep_tlp writes[2];
      int tags[2];
      for (int w = 0; w < 2; w++) begin
        if (w == 1) env.wait_cycles(gap);
        tags[w] = env.rc.allocate_tag();
        writes[w] = hep_tlp::config_request(1, 0, {env.bus, 8'(f)}, 12'h004,
                                            w ? CMD_VF_MASTER : 32'h0, 4'hF,
                                            env.rc.requester_id, 8'(tags[w]));
        env.rc.send(writes[w]);
      end
      for (int w = 0; w < 2; w++) begin
        hep_tlp completion;
        env.rc.wait_completion(tags[w], env.completion_timeout, completion);
        if (hep_check::ok(completion != null, $sformatf("no completion for the Command write %0d of VF %0d", w, f)))
          hep_check::equal(completion.status, 0, $sformatf("status of the Command write %0d of VF %0d", w, f));
        env.model.config_write(f, 12'h004, w ? CMD_VF_MASTER : 32'h0, 4'hF, env.bus, writes[w].arrival);
      end
      cleared = writes[0].arrival;
      set_again = writes[1].arrival;
    endtask

    // Polls a ring control register until the error bit is set and busy is
    // clear, or the bound has passed. Returns the last value, the cycle of
    // the first read that showed the error bit, and the cycle of the last.
    task withdrawn_ring_stop(int q, bit tx, output bit [63:0] value, output longint unsigned error_seen,
                             output longint unsigned seen);
      bit [19:0] control = pair_block(q) + (tx ? 20'h28 : 20'h08);
      longint unsigned start = env.vif.cycle;
      error_seen = 0;
      do begin
        env.wait_cycles(16);
        env.mmio_read(0, control, value);
        if (value[31] && error_seen == 0) error_seen = env.vif.cycle;
      end while (!(value[31] && !value[30]) && env.vif.cycle < start + WITHDRAWN_END_WAIT);
      seen = env.vif.cycle;
    endtask

    // Run without a clear. The credits come back, and the read that waited
    // must leave within WITHDRAWN_LEAVE cycles. A table read of VF 1 is
    // looked for when walk is set, otherwise a read into [start, start + bytes).
    task withdrawn_reference(bit walk, bit [63:0] start, longint unsigned bytes, int read_mark,
                             output string seen);
      longint unsigned returned;
      int found = -1;
      return_np_credits();
      returned = env.vif.cycle;
      while (found < 0 && env.vif.cycle < returned + WITHDRAWN_LEAVE) begin
        env.wait_cycles(1);
        for (int i = read_mark; i < env.monitor.read_log.size() && found < 0; i++)
          if (walk ? table_read(1, env.monitor.read_log[i]) : first_read_of(start, bytes, i) == i)
            found = i;
      end
      hep_check::ok(found >= 0, $sformatf("reference: no read within %0d cycles of the credits returning",
                                          WITHDRAWN_LEAVE));
      seen = (found < 0) ? "no read after the credits returned"
                         : $sformatf("no clear, the waiting read left %0d cycles after the credits returned",
                                     env.monitor.read_log[found].cycle - returned);
      withdrawn_reads_settle();
      env.wait_quiet(WITHDRAWN_QUIET);
      env.check_all();
    endtask

    // A descriptor read of the PF ring takes the last non-posted credit
    task withdrawn_pf_last_credit(bit [63:0] pf_base);
      int read_mark = env.monitor.read_log.size();
      held_rx_post(WITHDRAWN_PF_PAIR, pf_base, 0, 2);
      env.ring_tail(WITHDRAWN_PF_PAIR, 0, 2);
      wait_read_of(pf_base, 16 * 2, read_mark, "descriptor read of the PF ring");
    endtask

    // Waits until the host has answered every read and none has left for a while
    task withdrawn_reads_settle();
      longint unsigned start = env.vif.cycle;
      longint unsigned last_change = env.vif.cycle;
      int seen = env.monitor.read_log.size();
      while (env.vif.cycle < last_change + WITHDRAWN_SETTLE && env.vif.cycle < start + WITHDRAWN_QUIET) begin
        env.wait_cycles(8);
        if (env.monitor.read_log.size() != seen || env.responder.pending.size() > 0) begin
          seen = env.monitor.read_log.size();
          last_change = env.vif.cycle;
        end
      end
    endtask

    function int withdrawn_table_reads(int f, int from_index);
      int count = 0;
      for (int i = from_index; i < env.monitor.read_log.size(); i++)
        if (table_read(f, env.monitor.read_log[i])) count++;
      return count;
    endfunction

    // Reads into [start, start + bytes) from from_index, with their cycles from W
    function string withdrawn_reads_text(bit [63:0] start, longint unsigned bytes, int from_index,
                                      longint unsigned cleared);
      string text = "";
      for (int i = from_index; i < env.monitor.read_log.size(); i++) begin
        hep_tlp read = env.monitor.read_log[i];
        if (read.first_byte() < start + bytes && start < read.first_byte() + read.request_bytes())
          text = {text, $sformatf(" %0d bytes at %h, tag %0d, W + %0d", read.request_bytes(), read.first_byte(),
                                  read.tag, longint'(read.cycle) - longint'(cleared))};
      end
      return (text == "") ? " none" : text;
    endfunction

    function string withdrawn_when(longint unsigned cycle, longint unsigned cleared);
      return (cycle == 0) ? "never" : $sformatf("at W + %0d", longint'(cycle) - longint'(cleared));
    endfunction

    function string withdrawn_reason(int reason);
      case (reason)
        XL_NOT_PRESENT:  return "not present";
        XL_PERMISSION:   return "permission";
        XL_OUT_OF_RANGE: return "out of range";
        XL_READ_ERROR:   return "table read error";
        XL_VF_DISABLED:  return "VF disabled";
        default:         return "unknown";
      endcase
    endfunction

    // Counters of VF 1 and the PF, ports and rings against the model after
    // one frame into VF 1's stopped RX ring and two into the PF's
    task withdrawn_frames_after(string what);
      send_vlan_frames(WITHDRAWN_VF_VLAN, 1, WITHDRAWN_LENGTH);
      send_vlan_frames(WITHDRAWN_PF_VLAN, 2, WITHDRAWN_LENGTH + 40);
      env.wait_quiet(WITHDRAWN_QUIET);
      env.check_all();
      expect_register(0, pair_block(WITHDRAWN_PF_PAIR) + 20'h10, 2, 64'hFFF, {"RX_HEAD of the PF ring ", what});
      expect_register(0, pair_block(WITHDRAWN_VF_PAIR) + 20'h10, 0, 64'hFFF, {"RX_HEAD of VF 1 ", what});
    endtask

    // =========================================================================
    // withdrawn_walk
    // =========================================================================

    // The PF ring's descriptor read takes the last non-posted credit, then
    // VF 1 posts two RX descriptors. The walk of its ring page presents its
    // first table read, which waits at egress. VF 1's Bus Master Enable is
    // cleared and set again G cycles later. The table read is withdrawn, the
    // walk ends with one fault of reason 5 for the ring page, and the
    // descriptor read that needed it stops the ring with no read sent.
    task withdrawn_walk(int gap, output string seen);
      bit [63:0] vf_base;
      bit [63:0] pf_base;
      bit [63:0] control;
      bit [63:0] expected_control = 64'h8000_0100 | 3;
      byte unsigned records[$][$];
      longint unsigned order;
      longint unsigned cleared;
      longint unsigned set_again;
      longint unsigned stopped;
      longint unsigned error_seen;
      int read_mark;
      int vf_records = 0;
      int reason = -1;

      // VF ring of 8 and the PF ring
      withdrawn_restart();
      vf_base = env.ring_memory(1, ring_iova, 3);
      env.queue_assign(WITHDRAWN_VF_PAIR, 1, 0);
      env.ring_setup(WITHDRAWN_VF_PAIR, 0, vf_base, 3, 0, 0);
      for (int i = 0; i < 2; i++) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 4096;
        void'(env.tables[1].map_buffer(buffer, 2048));
        env.write_descriptor(1, vf_base, i, buffer, 2048);
      end
      held_rx_ring(WITHDRAWN_PF_PAIR, 0, pf_base);
      env.flush_writes();
      freeze_np_credits();

      withdrawn_pf_last_credit(pf_base);

      // VF 1's walk waits at egress
      read_mark = env.monitor.read_log.size();
      order = next_link_order();
      env.ring_tail(WITHDRAWN_VF_PAIR, 0, 2);
      env.wait_cycles(WITHDRAWN_PRESENT);
      hep_check::equal(withdrawn_table_reads(1, read_mark), 0, $sformatf("G %0d: table reads of VF 1 sent without a non-posted credit", gap));
      if (gap < 0) begin
        withdrawn_reference(1, 0, 0, read_mark, seen);
        return;
      end

      // Short clear
      withdrawn_pulse(1, gap, cleared, set_again);
      withdrawn_ring_stop(WITHDRAWN_VF_PAIR, 0, control, error_seen, stopped);
      env.wait_cycles(200);
      fault_records(order, records);
      foreach (records[r]) if (records[r][8] == 1) begin
        bit [63:0] iova;
        for (int b = 0; b < 8; b++) iova[8*b +: 8] = records[r][b];
        vf_records++;
        reason = records[r][9];
        hep_check::equal(records[r][9], XL_VF_DISABLED, $sformatf("G %0d: fault reason of the walk whose read was withdrawn", gap));
        hep_check::equal(iova[63:12], vf_base[63:12], $sformatf("G %0d: fault IOVA page", gap));
        hep_check::equal(records[r][10], ACCESS_READ, $sformatf("G %0d: fault access", gap));
      end
      hep_check::equal(records.size(), 1, $sformatf("G %0d: fault records after the short clear", gap));
      hep_check::equal(vf_records, 1, $sformatf("G %0d: fault records of VF 1", gap));
      hep_check::equal(control[31:0], expected_control[31:0],
                       $sformatf("G %0d: RX_CTRL of VF 1 after the walk ended", gap));
      expect_fq_status(0, 0, $sformatf("G %0d after the walk ended", gap));
      env.model.stop_ring(env.model.rx_ring[WITHDRAWN_VF_PAIR]);
      if (error_seen != 0)
        env.monitor.forbid_reads(1, phys_of(1, vf_base), 16 * 8, error_seen,
                                 "the error bit of VF 1's ring was read by the host");

      // Credits back
      return_np_credits();
      env.wait_cycles(WITHDRAWN_AFTER);
      hep_check::equal(withdrawn_table_reads(1, read_mark), 0, $sformatf("G %0d: table reads of VF 1 after the withdrawal", gap));
      hep_check::equal(reads_of(phys_of(1, vf_base), 16 * 8, read_mark), 0,
                       $sformatf("G %0d: descriptor reads of the stopped VF 1 ring", gap));
      hep_check::equal(env.responder.pending.size(), 0, $sformatf("G %0d: reads not answered after the credits returned", gap));
      withdrawn_frames_after($sformatf("at G %0d", gap));

      seen = $sformatf("W = %0d, set at W + %0d, %0d fault records, reason %0d (%s), error bit read %s, RX_CTRL %h at W + %0d",
                       cleared, set_again - cleared, records.size(), reason, withdrawn_reason(reason),
                       withdrawn_when(error_seen, cleared), control[31:0], stopped - cleared);
    endtask

    // =========================================================================
    // withdrawn_tx_buffer
    // =========================================================================

    // A first frame of VF 1 warms the translations of its TX ring page and
    // buffer page. Then VF 1's descriptor read takes the last non-posted
    // credit and the buffer read of its second frame waits at egress. VF 1's
    // Bus Master Enable is cleared and set again G cycles later. The buffer
    // read is withdrawn and the frame completes with status 2 and no fault
    // record. A third frame is sent once the credits return.
    task withdrawn_tx_buffer(int gap, output string seen);
      int q = 4;
      bit [63:0] base;
      bit [63:0] page;
      bit [63:0] slot;
      bit [63:0] buffers[3];
      byte unsigned records[$][$];
      longint unsigned order;
      longint unsigned cleared;
      longint unsigned set_again;
      longint unsigned written = 0;
      longint unsigned answered;
      longint unsigned start;
      hep_outcome outcome;
      int read_mark;
      int write_mark;
      int index;

      // Ring of 16, three buffers in one page
      withdrawn_restart();
      base = env.ring_memory(1, ring_iova, 4);
      env.queue_assign(q, 1, 0);
      env.ring_setup(q, 1, base, 4, 0, 0);
      page = env.tables[1].map_buffer(buffer_iova, 4096, 1, 0);
      for (int i = 0; i < 3; i++) begin
        buffers[i] = page + 64'(i) * 64'h400;
        for (int b = 0; b < WITHDRAWN_LENGTH; b++) env.host.write8(buffers[i] + b, 8'(b * 3 + 17 * i + gap));
      end
      slot = phys_of(1, base + 16);

      // Warm-up frame
      env.write_descriptor(1, base, 0, buffer_iova, WITHDRAWN_LENGTH);
      env.ring_tail(q, 1, 1);
      env.wait_quiet(WITHDRAWN_QUIET);
      withdrawn_reads_settle();
      freeze_np_credits();

      // Descriptor read takes the last credit, the buffer read waits
      read_mark = env.monitor.read_log.size();
      answered = env.rc.completions_sent.exists(1) ? env.rc.completions_sent[1] : 0;
      env.write_descriptor(1, base, 1, buffer_iova + 64'h400, WITHDRAWN_LENGTH);
      env.ring_tail(q, 1, 2);
      outcome = env.model.tx_ring[q].used[1];
      wait_read_of(slot, 16, read_mark, "TX descriptor read of VF 1");
      start = env.vif.cycle;
      while (!(env.rc.completions_sent.exists(1) && env.rc.completions_sent[1] > answered) &&
             env.vif.cycle < start + WITHDRAWN_END_WAIT)
        env.wait_cycles(1);
      hep_check::ok(env.rc.completions_sent.exists(1) && env.rc.completions_sent[1] > answered,
                    $sformatf("G %0d: no completion for the TX descriptor read of VF 1", gap));
      env.wait_cycles(WITHDRAWN_PRESENT);
      hep_check::equal(reads_of(buffers[1], WITHDRAWN_LENGTH, read_mark), 0,
                       $sformatf("G %0d: buffer reads sent without a non-posted credit", gap));
      if (gap < 0) begin
        withdrawn_reference(0, buffers[1], WITHDRAWN_LENGTH, read_mark, seen);
        return;
      end

      // Short clear
      order = next_link_order();
      write_mark = env.host.writes.size();
      withdrawn_pulse(1, gap, cleared, set_again);
      outcome.kind = OUT_TX_FAILED;
      outcome.wb_status = DESC_ST_XLATE;
      outcome.wb_length = 0;
      outcome.frame = null;
      outcome.counter = CNT_TX_ERROR;
      env.model.counters[1][CNT_TX_SENT]--;
      env.model.counters[1][CNT_TX_ERROR]++;
      wait_write_in(slot, 16, write_mark, WITHDRAWN_END_WAIT, index);
      if (hep_check::ok(index >= 0, $sformatf("G %0d: no writeback of the frame whose read was withdrawn", gap))) begin
        written = env.host.writes[index].cycle;
        env.monitor.forbid_reads(1, buffers[1], WITHDRAWN_LENGTH, written,
                                 "its descriptor was written back after the withdrawal");
      end
      env.wait_cycles(200);
      hep_check::equal(env.host.read8(slot + 11) & 8'h01, 1, $sformatf("G %0d: done bit of the frame", gap));
      hep_check::equal(env.host.read8(slot + 10), DESC_ST_XLATE, $sformatf("G %0d: status of the frame whose read was withdrawn", gap));
      fault_records(order, records);
      hep_check::equal(records.size(), 0, $sformatf("G %0d: fault records after the short clear", gap));
      expect_fq_status(0, 0, $sformatf("G %0d after the frame failed", gap));

      // Credits back, then a third frame
      return_np_credits();
      env.wait_cycles(WITHDRAWN_AFTER);
      hep_check::equal(reads_of(buffers[1], WITHDRAWN_LENGTH, read_mark), 0,
                       $sformatf("G %0d: buffer reads of the failed frame", gap));
      env.write_descriptor(1, base, 2, buffer_iova + 64'h800, WITHDRAWN_LENGTH);
      env.ring_tail(q, 1, 3);
      env.wait_quiet(WITHDRAWN_QUIET);
      env.check_all();
      expect_register(0, pair_block(q) + 20'h30, 3, 64'hFFF, $sformatf("TX_HEAD at G %0d", gap));

      seen = $sformatf("W = %0d, set at W + %0d, written back %s with status %0d, %0d fault records",
                       cleared, set_again - cleared, withdrawn_when(written, cleared),
                       env.host.read8(slot + 10), records.size());
    endtask

    // =========================================================================
    // withdrawn_rx_desc
    // =========================================================================

    // VF 1's ring page is walked and two descriptors are read while the
    // credits flow. The PF ring's read then takes the last non-posted credit,
    // and VF 1's next descriptor reads wait at egress. VF 1's Bus Master
    // Enable is cleared and set again G cycles later. The reads are
    // withdrawn, and the ring stops as after a failed read, with no fault
    // record.
    task withdrawn_rx_desc(int gap, output string seen);
      bit [63:0] vf_base;
      bit [63:0] vf_phys;
      bit [63:0] pf_base;
      bit [63:0] control;
      bit [63:0] expected_control = 64'h8000_0100 | 4;
      byte unsigned records[$][$];
      longint unsigned order;
      longint unsigned cleared;
      longint unsigned set_again;
      longint unsigned stopped;
      longint unsigned error_seen;
      longint unsigned returned;
      string late;
      int read_mark;

      // VF ring of 16, read ahead twice
      withdrawn_restart();
      vf_base = env.ring_memory(1, ring_iova, 4);
      vf_phys = phys_of(1, vf_base);
      env.queue_assign(WITHDRAWN_VF_PAIR, 1, 0);
      env.ring_setup(WITHDRAWN_VF_PAIR, 0, vf_base, 4, 0, 0);
      void'(env.tables[1].map_buffer(buffer_iova, 16 * 4096));
      for (int i = 0; i < 10; i++)
        env.write_descriptor(1, vf_base, i, buffer_iova + 64'(i) * 4096, 2048);
      read_mark = env.monitor.read_log.size();
      env.ring_tail(WITHDRAWN_VF_PAIR, 0, 2);
      wait_read_of(vf_phys, 16 * 2, read_mark, "first descriptor read of VF 1");
      held_rx_ring(WITHDRAWN_PF_PAIR, 0, pf_base);
      withdrawn_reads_settle();
      freeze_np_credits();

      withdrawn_pf_last_credit(pf_base);

      // VF 1's reads wait at egress
      read_mark = env.monitor.read_log.size();
      order = next_link_order();
      env.ring_tail(WITHDRAWN_VF_PAIR, 0, 10);
      env.wait_cycles(WITHDRAWN_PRESENT);
      hep_check::equal(reads_of(vf_phys + 16 * 2, 16 * 8, read_mark), 0,
                       $sformatf("G %0d: descriptor reads of VF 1 sent without a non-posted credit", gap));
      if (gap < 0) begin
        withdrawn_reference(0, vf_phys + 16 * 2, 16 * 8, read_mark, seen);
        return;
      end

      // Short clear
      withdrawn_pulse(1, gap, cleared, set_again);
      withdrawn_ring_stop(WITHDRAWN_VF_PAIR, 0, control, error_seen, stopped);
      env.wait_cycles(200);
      hep_check::equal(control[31:0], expected_control[31:0],
                       $sformatf("G %0d: RX_CTRL of VF 1 after its reads were withdrawn", gap));
      fault_records(order, records);
      hep_check::equal(records.size(), 0, $sformatf("G %0d: fault records after the short clear", gap));
      expect_fq_status(0, 0, $sformatf("G %0d after the ring stopped", gap));
      env.model.stop_ring(env.model.rx_ring[WITHDRAWN_VF_PAIR]);
      if (error_seen != 0)
        env.monitor.forbid_reads(1, vf_phys + 16 * 2, 16 * 8, error_seen,
                                 "the error bit of VF 1's ring was read by the host");

      // Credits back
      return_np_credits();
      returned = env.vif.cycle;
      env.wait_cycles(WITHDRAWN_AFTER);
      hep_check::equal(reads_of(vf_phys + 16 * 2, 16 * 8, read_mark), 0,
                       $sformatf("G %0d: descriptor reads of the stopped VF 1 ring", gap));
      late = withdrawn_reads_text(vf_phys, 16 * 16, read_mark, cleared);
      hep_check::equal(env.responder.pending.size(), 0, $sformatf("G %0d: reads not answered after the credits returned", gap));
      withdrawn_frames_after($sformatf("at G %0d", gap));

      seen = $sformatf("W = %0d, set at W + %0d, error bit read %s, RX_CTRL %h at W + %0d, %0d fault records, credits back at W + %0d, reads of the ring:%s",
                       cleared, set_again - cleared, withdrawn_when(error_seen, cleared), control[31:0],
                       stopped - cleared, records.size(), returned - cleared, late);
    endtask
