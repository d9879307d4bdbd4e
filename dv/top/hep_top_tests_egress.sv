// =============================================================================
// hep_top_tests_egress.sv : held reads, error precedence and completion attributes
// =============================================================================

    // Test bounds, not design limits
    localparam int EGRESS_READ_WAIT     = 3000;
    localparam int EGRESS_TX_HOLD       = 3000;
    localparam int EGRESS_FLR_READY     = 10000;
    localparam int EGRESS_AFTER_RELEASE = 3000;
    localparam int EGRESS_MESSAGE_WAIT  = 200;

    // Stimulus of the held reads
    localparam int HELD_CPL_TIMEOUT     = 700;
    localparam int HELD_SECOND_POST     = 300;
    localparam int HELD_ERROR_POLL      = 2330;
    localparam int HELD_CREDIT_RETURN   = 300;

    // Register bits
    localparam int AER_UNSUPPORTED      = 20;

    task run_egress(string name, output bit known);
      known = 1;
      case (name)
        "held_read_rx_desc":     held_read_rx_desc();
        "held_read_tx_buffer":   held_read_tx_buffer();
        "held_read_vf_flr":      held_read_vf_flr();
        "poisoned_unsupported":  poisoned_unsupported();
        "completion_attributes": completion_attributes();
        default:                 known = 0;
      endcase
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    // One non-posted credit of each kind, the others ample, all returned
    // within 10 cycles, and CPL_TIMEOUT of 700 cycles
    task held_bring_up(int num_vfs);
      env.credits.capacity = '{32, 256, 1, 1, 32, 256};
      env.credits.infinite = '{0, 0, 0, 0, 0, 0};
      env.credits.return_delay_min = 1;
      env.credits.return_delay_max = 10;
      bring_up(num_vfs);
      env.mmio_write(0, 20'h90000, HELD_CPL_TIMEOUT);
      env.flush_writes();
    endtask

    // Waits until every non-posted credit is back, then the host keeps them
    task freeze_np_credits();
      longint unsigned start = env.vif.cycle;
      while (env.credits.limit[CREDIT_NPH] != env.credits.consumed[CREDIT_NPH] + 1 &&
             env.vif.cycle < start + EGRESS_READ_WAIT)
        env.wait_cycles(1);
      hep_check::equal(env.credits.limit[CREDIT_NPH] - env.credits.consumed[CREDIT_NPH], 1,
                       "non-posted header credits free before the host keeps them");
      env.credits.starve(CREDIT_NPH, 1);
      env.credits.starve(CREDIT_NPD, 1);
    endtask

    function void return_np_credits();
      env.credits.starve(CREDIT_NPH, 0);
      env.credits.starve(CREDIT_NPD, 0);
    endfunction

    // Index in the read log of the first read of [start, start + bytes) from
    // from_index, or -1
    function int first_read_of(bit [63:0] start, longint unsigned bytes, int from_index);
      for (int i = from_index; i < env.monitor.read_log.size(); i++) begin
        bit [63:0] first = env.monitor.read_log[i].first_byte();
        bit [63:0] stop = first + env.monitor.read_log[i].request_bytes();
        if (first < start + bytes && start < stop) return i;
      end
      return -1;
    endfunction

    // Reads the control register of a PF ring and returns the cycle in which
    // its completion left, from which the value is known to the host
    task ring_control(int q, bit tx, output bit [63:0] value, output longint unsigned seen);
      env.mmio_read(0, pair_block(q) + (tx ? 20'h28 : 20'h08), value);
      seen = env.vif.cycle;
    endtask

    // PF RX ring of 8 on pair q for local queue l, with fresh 2 KB buffers
    task held_rx_ring(int q, int l, output bit [63:0] base);
      base = env.host.alloc(16 * 8, 4096);
      env.queue_assign(q, 0, l);
      env.ring_setup(q, 0, base, 3, 0, 0);
    endtask

    function void held_rx_post(int q, bit [63:0] base, int first, int count);
      for (int i = first; i < first + count; i++)
        env.write_descriptor(0, base, i, env.host.alloc(2048, 4096), 2048);
    endfunction

    // =========================================================================
    // held_read_rx_desc
    // =========================================================================

    // Six PF RX rings on pairs 4 to 9. With the non-posted credits kept by
    // the host, ring 0's descriptor read takes the last one and ring 1's read
    // waits at egress. The rings are polled at fixed times, and the test
    // accepts either outcome of ring 1: its read reported failed (error bit
    // set) and never sent, or its read still pending and then sent and
    // answered once the credits come back.
    task held_read_rx_desc();
      bit [63:0] base[6];
      bit [63:0] control;
      longint unsigned error_seen;
      longint unsigned returned;
      int first_pair = 4;
      int read_mark;
      int index;
      bit ring1_failed;

      held_bring_up(2);
      for (int r = 0; r < 6; r++) held_rx_ring(first_pair + r, r, base[r]);
      env.instance_map(0, 100, 0);
      env.flush_writes();
      freeze_np_credits();
      read_mark = env.monitor.read_log.size();

      // Ring 0 takes the last credit and completes
      held_rx_post(first_pair, base[0], 0, 2);
      env.ring_tail(first_pair, 0, 2);
      wait_read_of(base[0], 16 * 2, read_mark, "descriptor read of ring 0");
      index = first_read_of(base[0], 16 * 2, read_mark);
      if (index >= 0)
        $display("held_read_rx_desc: ring 0 read with tag %0d at cycle %0d",
                 env.monitor.read_log[index].tag, env.monitor.read_log[index].cycle);

      // Ring 1's read waits at egress
      env.wait_cycles(HELD_SECOND_POST);
      held_rx_post(first_pair + 1, base[1], 0, 2);
      env.ring_tail(first_pair + 1, 0, 2);
      env.wait_cycles(HELD_ERROR_POLL);
      hep_check::equal(reads_of(base[1], 16 * 2, read_mark), 0,
                       "descriptor reads of ring 1 sent without a non-posted credit");
      ring_control(first_pair + 1, 0, control, error_seen);
      ring1_failed = control[31];
      $display("held_read_rx_desc: ring 1 RX_CTRL %h at cycle %0d", control[31:0], error_seen);
      if (ring1_failed) begin
        env.model.stop_ring(env.model.rx_ring[first_pair + 1]);
        env.monitor.forbid_reads(0, base[1], 16 * 8, error_seen,
                                 "the error bit of ring 1 was read by the host");
      end

      // Rings 2 to 5, then the credits come back
      for (int r = 2; r < 6; r++) begin
        held_rx_post(first_pair + r, base[r], 0, 2);
        env.ring_tail(first_pair + r, 0, 2);
      end
      env.wait_cycles(HELD_CREDIT_RETURN);
      return_np_credits();
      returned = env.vif.cycle;
      for (int r = 2; r < 6; r++)
        wait_read_of(base[r], 16 * 2, read_mark, $sformatf("descriptor read of ring %0d", r));
      env.wait_cycles(EGRESS_AFTER_RELEASE);
      for (int r = 2; r < 6; r++)
        hep_check::equal(reads_of(base[r], 16 * 2, read_mark), 1,
                         $sformatf("descriptor reads of ring %0d", r));
      if (ring1_failed) begin
        expect_register(0, pair_block(first_pair + 1) + 20'h08, 32'h8000_0103, 64'hC000_01FF,
                        "RX_CTRL of ring 1 after the credits returned");
      end else begin
        hep_check::equal(reads_of(base[1], 16 * 2, read_mark), 1,
                         "descriptor reads of ring 1 after the credits returned");
        hep_check::equal(env.responder.pending.size(), 0,
                         "reads not answered by the host after the credits returned");
      end
      $display("held_read_rx_desc: credits returned at cycle %0d, ring 1 %s", returned,
               ring1_failed ? "failed" : "served");

      // Two frames into each served ring
      for (int r = ring1_failed ? 2 : 1; r < 6; r++) begin
        env.default_action(0, ACT_DELIVER, r);
        send_vlan_frames(100, 2, 200 + 40 * r);
      end
      env.wait_quiet(40000);
      env.check_all();
      for (int r = ring1_failed ? 2 : 1; r < 6; r++)
        expect_register(0, pair_block(first_pair + r) + 20'h10, 2, 64'hFFF,
                        $sformatf("RX_HEAD of ring %0d", r));
    endtask

    // =========================================================================
    // held_read_tx_buffer
    // =========================================================================

    // One PF TX frame of 200 bytes whose buffer read waits at egress while
    // the host keeps the non-posted credits. The frame either fails with
    // status 3 while the read waits, and then its read never leaves, or is
    // read and sent once the credits return. Never both.
    task held_read_tx_buffer();
      int q = 4;
      int length = 200;
      bit [63:0] base;
      bit [63:0] buffer;
      longint unsigned held_from;
      longint unsigned written = 0;
      int read_mark;
      int write_mark;
      int found;
      hep_outcome outcome;

      held_bring_up(2);
      base = env.host.alloc(16 * 16, 4096);
      buffer = env.host.alloc(4096, 4096);
      for (int b = 0; b < length; b++) env.host.write8(buffer + b, 8'(b * 5 + 1));
      env.queue_assign(q, 0, 0);
      env.ring_setup(q, 1, base, 4, 0, 0);
      env.write_descriptor(0, base, 0, buffer, length);
      env.flush_writes();
      freeze_np_credits();

      // The descriptor read takes the last credit, the buffer read waits
      read_mark = env.monitor.read_log.size();
      write_mark = env.host.writes.size();
      env.ring_tail(q, 1, 1);
      outcome = env.model.tx_ring[q].used[0];
      wait_read_of(base, 16, read_mark, "TX descriptor read");
      held_from = env.vif.cycle;

      // Credits held, watching for the writeback
      while (env.vif.cycle < held_from + EGRESS_TX_HOLD) begin
        env.wait_cycles(1);
        if (written == 0) begin
          found = first_write_in(base, 16, write_mark);
          if (found >= 0) written = env.host.writes[found].cycle;
        end
      end
      hep_check::equal(reads_of(buffer, length, read_mark), 0,
                       "buffer reads sent without a non-posted credit");
      if (written != 0) begin
        hep_check::equal(env.host.read8(base + 10), DESC_ST_READ_ERROR,
                         "status of the descriptor written back while its read waits");
        env.monitor.forbid_reads(0, buffer, length, written,
                                 "its descriptor was written back with status 3");
        outcome.kind = OUT_TX_FAILED;
        outcome.wb_status = DESC_ST_READ_ERROR;
        outcome.wb_length = 0;
        outcome.frame = null;
        env.model.counters[0][CNT_TX_SENT]--;
        env.model.counters[0][CNT_TX_ERROR]++;
        outcome.counter = CNT_TX_ERROR;
      end
      $display("held_read_tx_buffer: %s", (written != 0) ?
               $sformatf("written back with status 3 %0d cycles after the descriptor read",
                         written - held_from) : "no writeback while the read waits");

      // Credits back
      return_np_credits();
      env.wait_cycles(EGRESS_AFTER_RELEASE);
      if (written == 0) begin
        hep_check::equal(reads_of(buffer, length, read_mark), 1,
                         "buffer reads after the credits returned");
        hep_check::equal(env.responder.pending.size(), 0,
                         "reads not answered by the host after the credits returned");
      end
      env.wait_quiet(20000);
      env.check_all();
      hep_check::equal(messages_to(base, 0), 1, "writebacks of the descriptor");
      expect_register(0, pair_block(q) + 20'h30, 1, 64'hFFF, "TX_HEAD after the frame");
    endtask

    // =========================================================================
    // held_read_vf_flr
    // =========================================================================

    // VF 1's RX descriptor read waits at egress, the host keeps the
    // non-posted credits, and VF 1 is reset by FLR. The reset must end with
    // the credits still held, and the waiting read must never leave.
    task held_read_vf_flr();
      int vf_q = 3;
      int pf_q = 5;
      bit [63:0] vf_base;
      bit [63:0] vf_phys;
      bit [63:0] pf_base;
      longint unsigned flr_cycle;
      longint unsigned ready_cycle;
      bit ready;
      int read_mark;

      held_bring_up(2);
      vf_up(1, 1);
      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DELIVER, 0);

      // Ring page walked and two descriptors read while credits flow
      vf_base = env.ring_memory(1, ring_iova, 4);
      vf_phys = phys_of(1, vf_base);
      env.queue_assign(vf_q, 1, 0);
      env.ring_setup(vf_q, 0, vf_base, 4, 1, 0);
      void'(env.tables[1].map_buffer(buffer_iova, 16 * 4096));
      for (int i = 0; i < 10; i++)
        env.write_descriptor(1, vf_base, i, buffer_iova + 64'(i) * 4096, 2048);
      read_mark = env.monitor.read_log.size();
      env.ring_tail(vf_q, 0, 2);
      wait_read_of(vf_phys, 16 * 2, read_mark, "first descriptor read of VF 1");
      held_rx_ring(pf_q, 0, pf_base);
      env.wait_cycles(1000);
      freeze_np_credits();

      // A PF ring takes the last credit, then VF 1's read waits
      read_mark = env.monitor.read_log.size();
      held_rx_post(pf_q, pf_base, 0, 2);
      env.ring_tail(pf_q, 0, 2);
      wait_read_of(pf_base, 16 * 2, read_mark, "descriptor read of the PF ring");
      env.ring_tail(vf_q, 0, 10);
      env.wait_cycles(ERRORS_PRESENT);
      hep_check::equal(reads_of(vf_phys + 16 * 2, 16 * 8, read_mark), 0,
                       "VF 1 descriptor reads sent without a non-posted credit");

      // FLR with the credits still held
      env.vf_flr(1);
      flr_cycle = env.cfg_arrival;
      env.monitor.forbid_reads(1, vf_phys, 16 * 16, flr_cycle,
                               "the FLR of VF 1 arrived while its read waited at egress");
      env.wait_vf_ready(1, EGRESS_FLR_READY, ready_cycle, ready);
      $display("held_read_vf_flr: VF 1 %s %0d cycles after its FLR", ready ? "ready" : "not ready",
               ready_cycle - flr_cycle);
      hep_check::ok(ready, $sformatf("VF 1 not ready %0d cycles after its FLR with the non-posted credits held",
                                     EGRESS_FLR_READY));

      // Credits back, and the read of the reset VF stays away
      return_np_credits();
      env.wait_cycles(EGRESS_AFTER_RELEASE);
      hep_check::equal(reads_of(vf_phys + 16 * 2, 16 * 8, read_mark), 0,
                       "VF 1 descriptor reads sent after its FLR");
      if (!ready) begin
        env.wait_vf_ready(1, EGRESS_FLR_READY, ready_cycle, ready);
        hep_check::ok(ready, "VF 1 not ready after the credits returned");
      end
    endtask

    // =========================================================================
    // poisoned_unsupported
    // =========================================================================

    // AER of one received poisoned request that is also unsupported: UR is
    // logged with its header and signalled, poisoned TLP received is not
    task poisoned_ur_expect(hep_tlp request, int status_func, bit [7:0] message, int mark,
                            string what);
      bit [127:0] header = request.header_log();
      bit [31:0] value;
      int found = -1;
      env.wait_cycles(EGRESS_MESSAGE_WAIT);
      env.cfg_read(0, 12'h104, value);
      $display("poisoned_unsupported: %s, AER uncorrectable status %h", what, value);
      hep_check::ok(value[AER_UNSUPPORTED], {what, ": unsupported request not logged"});
      hep_check::ok(!value[AER_POISONED], {what, ": logged as poisoned TLP received"});
      env.cfg_expect(0, 12'h118, AER_UNSUPPORTED, 32'h1F, {what, ": first error pointer"});
      for (int i = 0; i < request.header_dw(); i++)
        env.cfg_expect(0, 12'(12'h11C + 4 * i), header[127 - 32*i -: 32], '1,
                       $sformatf("%s: header log dword %0d", what, i));
      for (int i = mark; i < env.monitor.messages.size(); i++)
        if (env.monitor.messages[i].message_code inside {MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL}) begin
          hep_check::equal(env.monitor.messages[i].message_code, message, {what, ": error message"});
          hep_check::equal(env.monitor.messages[i].requester_id, {env.bus, 8'h00},
                           {what, ": error message requester ID"});
          found = i;
          break;
        end
      hep_check::ok(found >= 0, {what, ": no error message"});
      if (status_func >= 0)
        env.cfg_expect(status_func, 12'h004, 32'h1 << (16 + ST_DETECTED_PARITY),
                       32'h1 << (16 + ST_DETECTED_PARITY), {what, ": Detected Parity Error"});
      env.cfg_write(0, 12'h104, '1);
      if (status_func >= 0) env.cfg_write(status_func, 12'h004, 32'hFFFF_0000, 4'b1100);
    endtask

    task poisoned_unsupported();
      byte unsigned bytes[$] = '{8'h11, 8'h22, 8'h33, 8'h44};
      hep_tlp request;
      hep_tlp completion;
      longint unsigned ready_cycle;
      bit ready;
      int tag;
      int mark;

      bring_up(4);
      env.enable_function(1);
      env.cfg_write(0, 12'h104, '1);
      env.cfg_write(0, 12'h004, 32'hFFFF_0000, 4'b1100);
      env.cfg_expect(0, 12'h048, 32'h0000_000F, 32'h0000_000F, "Device Control reporting enables");

      // Poisoned MWr to PF BAR0 + 200000h, which no BAR covers
      mark = env.monitor.messages.size();
      request = hep_tlp::mem_write(env.pf_bar + 64'h20_0000, bytes, env.rc.requester_id);
      request.ep = 1;
      env.rc.send(request);
      poisoned_ur_expect(request, 0, MSG_ERR_NONFATAL, mark, "poisoned MWr to no BAR");

      // Poisoned MWr to VF 1 with VF MSE clear
      env.cfg_write(0, 12'h158, 32'h0000_0001, 4'b0001);
      env.cfg_write(1, 12'h004, 32'hFFFF_0000, 4'b1100);
      mark = env.monitor.messages.size();
      request = hep_tlp::mem_write(env.bar_address(1, 20'h0810), bytes, env.rc.requester_id);
      request.ep = 1;
      env.rc.send(request);
      poisoned_ur_expect(request, 1, MSG_ERR_NONFATAL, mark, "poisoned MWr to a VF with VF MSE clear");
      env.cfg_write(0, 12'h158, 32'h0000_0019, 4'b0001);

      // Poisoned MWr to VF 2 while its reset waits for a read the host holds
      vf_up(2, 1);
      env.responder.hold_function[2] = 1;
      rx_ring_up(2, 6, 0, 4, 4, ring_iova, buffer_iova, 2048);
      env.wait_cycles(ERRORS_PRESENT);
      hep_check::ok(env.responder.pending_for(2) > 0, "no read of VF 2 held by the host");
      env.vf_flr(2);
      mark = env.monitor.messages.size();
      request = hep_tlp::mem_write(env.bar_address(2, 20'h0810), bytes, env.rc.requester_id);
      request.ep = 1;
      env.rc.send(request);
      poisoned_ur_expect(request, -1, MSG_ERR_NONFATAL, mark, "poisoned MWr to a VF in reset");
      env.responder.release_holds();
      env.wait_vf_ready(2, EGRESS_FLR_READY, ready_cycle, ready);
      hep_check::ok(ready, "VF 2 not ready after its held read was answered");
      // The polls of VF_ID in its reset were UR themselves
      env.cfg_write(0, 12'h104, '1);

      // Poisoned CfgWr0 to VF 10 with NumVFs 4, UR severity fatal
      env.cfg_write(0, 12'h10C, 32'h0010_0000);
      mark = env.monitor.messages.size();
      tag = env.rc.allocate_tag();
      request = hep_tlp::config_request(1, 0, {env.bus, 8'd10}, 12'h004, 32'h0000_0006, 4'hF,
                                        env.rc.requester_id, 8'(tag));
      request.ep = 1;
      env.rc.send(request);
      env.rc.wait_completion(tag, env.completion_timeout, completion);
      if (hep_check::ok(completion != null, "no completion for the poisoned CfgWr0 to VF 10"))
        hep_check::equal(completion.status, 3'b001, "completion status of the poisoned CfgWr0 to VF 10");
      poisoned_ur_expect(request, -1, MSG_ERR_FATAL, mark, "poisoned CfgWr0 to a VF that does not exist");
    endtask

    // =========================================================================
    // completion_attributes
    // =========================================================================

    // MRd of SCRATCH with ID-based ordering set and several TC, relaxed
    // ordering and no-snoop values: the CplD copies TC, RO and NS and clears
    // IDO. The TX monitor checks the same on every completion.
    task completion_attributes();
      bit [2:0] classes[4] = '{3'd0, 3'd3, 3'd5, 3'd7};
      bit [63:0] scratch = 64'h0F1E_2D3C_4B5A_6978;

      bring_up(1);
      env.mmio_write(0, 20'h00010, scratch);
      env.flush_writes();
      for (int i = 0; i < 4; i++) begin
        hep_tlp request;
        hep_tlp completion;
        bit [1:0] ordering = 2'(i);
        int tag = env.rc.allocate_tag();
        request = hep_tlp::mem_read(env.bar_address(0, 20'h00010), 8, env.rc.requester_id, 8'(tag));
        request.tc = classes[i];
        request.attr = {1'b1, ordering};
        env.rc.send(request);
        env.rc.wait_completion(tag, env.completion_timeout, completion);
        if (!hep_check::ok(completion != null, $sformatf("no completion for %s", request.describe())))
          continue;
        $display("completion_attributes: request TC %0d attributes %03b, CplD TC %0d attributes %03b",
                 request.tc, request.attr, completion.tc, completion.attr);
        hep_check::equal(completion.status, 0, "SCRATCH read status");
        hep_check::equal(completion.tc, classes[i], "CplD traffic class");
        hep_check::equal(completion.attr[1:0], ordering, "CplD relaxed ordering and no-snoop");
        hep_check::equal(completion.attr[2], 0, "CplD ID-based ordering");
        if (completion.data.size() == 8)
          hep_check::equal({completion.data[7], completion.data[6], completion.data[5],
                            completion.data[4], completion.data[3], completion.data[2],
                            completion.data[1], completion.data[0]}, scratch, "SCRATCH data");
      end
    endtask
