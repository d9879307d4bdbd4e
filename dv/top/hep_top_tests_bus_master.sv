// =============================================================================
// hep_top_tests_bus_master.sv : requests of functions without Bus Master Enable
// =============================================================================

    // Test bounds, not design limits
    localparam int BME_EVENT_DELAY      = 200;
    localparam int BME_HELD_WAIT        = 3000;
    localparam int BME_MESSAGE_WAIT     = 2000;
    localparam int BME_BUSY_WAIT        = 4000;
    localparam int BME_RECORD_SLACK     = 1500;
    localparam int BME_WALK_LATENCY     = 1500;
    localparam int BME_WALK_CLEAR_DELAY = 20;
    localparam int BME_WALK_WAIT        = 3 * BME_WALK_LATENCY + 2000;
    localparam int BME_RANDOM_FUNCS     = 4;
    localparam int BME_RANDOM_CYCLES    = 60000;
    localparam int BME_RANDOM_RING_LOG  = 7;
    localparam int BME_RANDOM_POSTED    = 120;
    localparam int BME_RANDOM_FIRST_Q   = 8;
    localparam int BME_VERDICT_SLACK    = 64;
    localparam int BME_FRAME_LIFETIME   = 4000;
    localparam int BME_SETTLE_QUIET     = 3000;
    localparam int BME_SETTLE_LIMIT     = 60000;
    localparam int BME_QUEUE_FRAME      = 9000;
    localparam int BME_QUEUE_LATENCY    = 200;
    localparam int BME_QUEUE_SLOW       = 3000;
    localparam int BME_QUEUE_RETURN     = 300;
    localparam int BME_QUEUE_SET        = 600;
    localparam int BME_QUEUE_WAIT       = 20000;
    localparam int BME_SHOWN_OFFSETS[11] = '{1, 2, 3, 4, 8, 12, 13, 14, 15, 16, 20};

    // Specified limits, in cycles from the arrival W of the clearing write
    localparam int MASTER_POSTED_CUTOFF = 13;
    localparam int MASTER_READ_CUTOFF   = 14;
    localparam int MASTER_DRAIN_CYCLES  = 45;

    // Register values
    localparam bit [31:0] CMD_PF_NO_MASTER = 32'h0000_0102;
    localparam bit [31:0] CMD_PF_MASTER    = 32'h0000_0106;
    localparam bit [31:0] CMD_VF_MASTER    = 32'h0000_0004;

    task run_bus_master(string name, output bit known);
      known = 1;
      case (name)
        "bme_msix_vf":      bme_msix_vf();
        "bme_pf_ring":      bme_pf_ring();
        "bme_fault_record": bme_fault_record();
        "bme_inv_record":   bme_inv_record();
        "bme_walk_level":   bme_walk_level();
        "bme_tx_queue":     bme_tx_queue();
        "bme_walk_shown":   bme_walk_shown();
        "bme_random":       bme_random();
        default:            known = 0;
      endcase
    endtask

    // =========================================================================
    // Request cut-off at the ports
    // =========================================================================

    // A window opens at the arrival W of a CfgWr0 that clears Bus Master
    // Enable of a function, or VF Enable for every VF, and closes at the
    // arrival of a write that sets the bit again. Posted requests are cut off
    // at W + MASTER_POSTED_CUTOFF and reads at W + MASTER_READ_CUTOFF, and
    // what was presented before may drain for MASTER_DRAIN_CYCLES more.
    //
    // The posted drain counts only cycles in which pcie_tx_ready is high and
    // the partner has room for a header and a full payload of every class.
    // The read drain counts every cycle of pcie_tx_ready high, because a read
    // still waiting for a credit at its cut-off has not reached the framer
    // and must be dropped.
    //
    // RX frame writes are told apart by address: the test registers its RX
    // buffers, and a write into one of them leaves the posted check, because
    // a write queued before the cut-off may wait for the packet buffer.
    bit              master_watching;
    longint          master_cleared[NUM_FUNC];
    longint          master_posted_silent[NUM_FUNC];
    longint          master_read_silent[NUM_FUNC];
    int              master_posted_drained[NUM_FUNC];
    int              master_read_drained[NUM_FUNC];
    longint          master_last[NUM_FUNC];
    longint          master_last_frame_write[NUM_FUNC];
    int              master_frame_writes[NUM_FUNC];
    int              master_late[NUM_FUNC];
    bit              master_vf_enable;
    string           master_log[$];
    bit [63:0]       master_buffer_start[NUM_FUNC][$];
    bit [63:0]       master_buffer_stop[NUM_FUNC][$];

    task master_watch();
      if (master_watching) return;
      master_watching = 1;
      master_forget();
      master_vf_enable = env.model.vf_enable;
      fork
        master_loop();
      join_none
    endtask

    function void master_forget();
      foreach (master_cleared[f]) begin
        master_cleared[f] = -1;
        master_reopen(f);
      end
    endfunction

    function void master_reopen(int f);
      master_posted_silent[f] = NEVER;
      master_read_silent[f] = NEVER;
      master_posted_drained[f] = 0;
      master_read_drained[f] = 0;
      master_last[f] = -1;
      master_last_frame_write[f] = -1;
      master_frame_writes[f] = 0;
      master_late[f] = 0;
    endfunction

    // RX buffer of function f at its physical address
    function void master_rx_buffer(int f, bit [63:0] start, longint unsigned bytes);
      master_buffer_start[f].push_back(start);
      master_buffer_stop[f].push_back(start + bytes);
    endfunction

    function bit master_frame_write(int f, bit [63:0] address);
      foreach (master_buffer_start[f][i])
        if (address >= master_buffer_start[f][i] && address < master_buffer_stop[f][i]) return 1;
      return 0;
    endfunction

    function bit master_room();
      int need[4] = '{1, 16, 1, 0};
      for (int k = CREDIT_PH; k <= CREDIT_NPD; k++)
        if (!env.credits.infinite[k] &&
            longint'(env.credits.limit[k]) - longint'(env.credits.consumed[k]) < need[k])
          return 0;
      return 1;
    endfunction

    function void master_open(int f, longint arrival);
      if (master_cleared[f] >= 0) return;
      master_cleared[f] = arrival;
      master_reopen(f);
    endfunction

    function void master_close(int f, longint arrival);
      if (master_cleared[f] < 0) return;
      master_log.push_back(master_describe(f, arrival));
      master_cleared[f] = -1;
      master_posted_silent[f] = NEVER;
      master_read_silent[f] = NEVER;
    endfunction

    function string master_describe(int f, longint closed_at);
      return $sformatf("function %0d: Bus Master Enable clear from W = %0d%s, last request at W + %0d, %0d after the cut-off, %0d RX frame writes (last at W + %0d)",
                       f, master_cleared[f],
                       (closed_at >= 0) ? $sformatf(" to W + %0d", closed_at - master_cleared[f]) : "",
                       (master_last[f] >= 0) ? master_last[f] - master_cleared[f] : -1,
                       master_late[f], master_frame_writes[f],
                       (master_last_frame_write[f] >= 0) ? master_last_frame_write[f] - master_cleared[f] : -1);
    endfunction

    // Configuration writes as they arrive on the RX stream
    function void master_rx_beat(longint arrival);
      byte unsigned bytes[$];
      hep_tlp tlp = new();
      int f;
      for (int i = 0; i < 4 * BEAT_DW; i++) bytes.push_back(env.vif.pcie_rx_data[8*i +: 8]);
      if (bytes[0] != FT_CFGWR0 || !tlp.decode(bytes)) return;
      f = tlp.completer_id[7:0];
      if (f >= NUM_FUNC) return;
      if ({tlp.register_number, 2'b00} == 12'h004 && tlp.first_be[0]) begin
        if (tlp.data[0][2]) master_close(f, arrival);
        else master_open(f, arrival);
      end
      if (f == 0 && {tlp.register_number, 2'b00} == 12'h158 && tlp.first_be[0]) begin
        if (master_vf_enable && !tlp.data[0][0])
          for (int vf = 1; vf < NUM_FUNC; vf++) master_open(vf, arrival);
        master_vf_enable = tlp.data[0][0];
      end
    endfunction

    // Header beat of a TLP on the TX stream
    function void master_tx_beat(longint cycle);
      bit [7:0] fmt_type = env.vif.pcie_tx_data[7:0];
      int f = int'(env.vif.pcie_tx_data[47:40]);
      bit posted = fmt_type[6];
      longint silent;
      if (!(fmt_type inside {FT_MRD32, FT_MRD64, FT_MWR32, FT_MWR64})) return;
      if (f >= NUM_FUNC || master_cleared[f] < 0) return;
      if (posted && master_frame_write(f, master_address())) begin
        master_frame_writes[f]++;
        master_last_frame_write[f] = cycle;
        return;
      end
      master_last[f] = cycle;
      silent = posted ? master_posted_silent[f] : master_read_silent[f];
      if (cycle < silent) return;
      master_late[f]++;
      hep_check::fail($sformatf("%s of function %0d to %h, %0d DW, leaves at W + %0d, after its Bus Master Enable cut-off at W + %0d and drain to W + %0d",
                                request_kind(fmt_type), f, master_address(), master_length(),
                                cycle - master_cleared[f],
                                posted ? MASTER_POSTED_CUTOFF : MASTER_READ_CUTOFF,
                                silent - master_cleared[f]));
    endfunction

    // Address and Length of the request header on the TX stream
    function bit [63:0] master_address();
      bit [63:0] address = 0;
      int words = env.vif.pcie_tx_data[5] ? 8 : 4;
      for (int b = 0; b < words; b++) address = {address[55:0], env.vif.pcie_tx_data[8*(8 + b) +: 8]};
      return address & ~64'h3;
    endfunction

    function int master_length();
      int length = int'({env.vif.pcie_tx_data[17:16], env.vif.pcie_tx_data[31:24]});
      return (length == 0) ? 1024 : length;
    endfunction

    static function string request_kind(bit [7:0] fmt_type);
      return fmt_type[6] ? "MWr" : "MRd";
    endfunction

    task master_loop();
      forever begin
        longint now;
        bit ready;
        bit room;
        @(posedge env.vif.clk);
        now = longint'(env.vif.cycle);
        if (env.vif.rst_n !== 1'b1) begin
          foreach (master_cleared[f]) master_close(f, now);
          master_vf_enable = 0;
          continue;
        end
        if (env.vif.pcie_rx_valid === 1'b1 && env.vif.pcie_rx_ready === 1'b1 &&
            env.vif.pcie_rx_sop === 1'b1 && env.vif.pcie_rx_eop === 1'b1)
          master_rx_beat(now);
        if (env.vif.pcie_tx_valid === 1'b1 && env.vif.pcie_tx_ready === 1'b1 &&
            env.vif.pcie_tx_sop === 1'b1)
          master_tx_beat(now);
        ready = env.vif.pcie_tx_ready === 1'b1;
        room = ready && master_room();
        foreach (master_cleared[f]) begin
          if (master_cleared[f] < 0) continue;
          if (master_posted_silent[f] == NEVER && now >= master_cleared[f] + MASTER_POSTED_CUTOFF && room) begin
            master_posted_drained[f]++;
            if (master_posted_drained[f] >= MASTER_DRAIN_CYCLES) master_posted_silent[f] = now + 1;
          end
          if (master_read_silent[f] == NEVER && now >= master_cleared[f] + MASTER_READ_CUTOFF && ready) begin
            master_read_drained[f]++;
            if (master_read_drained[f] >= MASTER_DRAIN_CYCLES) master_read_silent[f] = now + 1;
          end
        end
      end
    endtask

    // Prints every window seen so far, open ones included
    function void master_report();
      foreach (master_log[i]) $display("bus master: %s", master_log[i]);
      foreach (master_cleared[f])
        if (master_cleared[f] >= 0) $display("bus master: %s (open)", master_describe(f, -1));
    endfunction

    // Waits until the given cycle of the interface count
    task wait_until(longint unsigned cycle);
      while (env.vif.cycle < cycle) env.wait_cycles(1);
    endtask

    // =========================================================================
    // bme_msix_vf
    // =========================================================================

    // VF 2 with MSI-X vector 0 programmed loses Bus Master Enable, and the PF
    // then sends it a mailbox message. The event waits in the PBA until the
    // bit is set again, and then one message leaves.
    task bme_msix_vf();
      bit [63:0] message = env.msix_address(2, 0);
      longint unsigned cleared;
      longint unsigned order;
      int mark;
      int found;

      bring_up(4);
      env.enable_function(2);
      env.msix_setup(2, 0);
      master_watch();
      env.wait_cycles(BME_EVENT_DELAY);

      // Clear, then PF_MSG and PF_TO_VF pending
      order = next_link_order();
      env.cfg_write(2, 12'h004, 0);
      cleared = env.cfg_arrival;
      wait_until(cleared + BME_EVENT_DELAY);
      for (int w = 0; w < 4; w++) env.mmio_write(0, 20'h08100 + 20'(8 * w), 64'h2222_0000_0000_0000 + w);
      env.mmio_write(0, 20'h08140, 1);
      env.wait_cycles(BME_HELD_WAIT);
      hep_check::equal(messages_to(message, order), 0,
                       "MSI-X messages of VF 2 vector 0 while its Bus Master Enable is clear");
      expect_register(2, 20'h01800, 1, 64'h1, "PBA bit of VF 2 vector 0 while its Bus Master Enable is clear");
      mailbox_control_expect(2, "VF 2 after the PF message");

      // Set again: the pending event is sent once
      order = next_link_order();
      mark = env.host.writes.size();
      env.cfg_write(2, 12'h004, CMD_VF_MASTER);
      wait_write_in(message, 4, mark, BME_MESSAGE_WAIT, found);
      hep_check::ok(found >= 0, $sformatf("no message of VF 2 vector 0 within %0d cycles of the Bus Master Enable set",
                                          BME_MESSAGE_WAIT));
      env.wait_cycles(BME_HELD_WAIT);
      hep_check::equal(messages_to(message, order), 1,
                       "MSI-X messages of VF 2 vector 0 after Bus Master Enable is set again");
      expect_register(2, 20'h01800, 0, 64'h1, "PBA bit of VF 2 vector 0 after the message");
      void'(env.board.check_messages());
      master_report();
    endtask

    // =========================================================================
    // bme_pf_ring
    // =========================================================================

    // The PF keeps Memory Space Enable and loses Bus Master Enable, then posts
    // two TX descriptors on its ring of pair 4. The ring reads nothing and sends
    // nothing. Once the ring is disabled and idle, the bit is set, the ring is
    // enabled afresh and two new frames go out.
    task bme_pf_ring();
      int q = 4;
      bit [19:0] control = pair_block(q) + 20'h28;
      bit [63:0] base;
      bit [63:0] buffers[$];
      bit [63:0] value;
      longint unsigned cleared;
      longint unsigned start;
      int read_mark;

      bring_up(1);
      master_watch();
      base = env.ring_memory(0, 0, 5);
      env.queue_assign(q, 0, 0);
      env.ring_setup(q, 1, base, 5, 0, 0);
      tx_buffers(0, 0, 4, 300, buffers);
      env.flush_writes();

      // Clear, then two descriptors and TAIL
      env.cfg_write(0, 12'h004, CMD_PF_NO_MASTER);
      cleared = env.cfg_arrival;
      wait_until(cleared + BME_EVENT_DELAY);
      read_mark = env.monitor.read_log.size();
      for (int i = 0; i < 2; i++) env.write_descriptor(0, base, i, buffers[i], 300);
      env.ring_tail(q, 1, 2);
      env.wait_cycles(BME_HELD_WAIT);
      hep_check::equal(reads_of(base, 16 * 32, read_mark), 0,
                       "descriptor reads of the PF TX ring while its Bus Master Enable is clear");
      hep_check::equal(env.mac_tx[0].received.size() + env.mac_tx[1].received.size(), 0,
                       "frames sent from the PF ring while its Bus Master Enable is clear");
      expect_register(0, control + 8, 0, 64'hFFF, "TX_HEAD of the PF ring while its Bus Master Enable is clear");
      env.mmio_read(0, control, value);
      $display("bme_pf_ring: TX_CTRL %h with Bus Master Enable clear", value[31:0]);
      env.model.abort_used(env.model.tx_ring[q], 0);

      // Ring disabled and idle, bit set, ring enabled afresh
      env.mmio_write(0, control, 64'h0000_0005);
      start = env.vif.cycle;
      do env.mmio_read(0, control, value);
      while (value[30] && env.vif.cycle < start + BME_BUSY_WAIT);
      hep_check::ok(!value[30], $sformatf("busy of the disabled PF ring still set after %0d cycles",
                                          BME_BUSY_WAIT));
      env.cfg_write(0, 12'h004, CMD_PF_MASTER);
      env.mmio_write(0, control, 64'h0000_0105);
      expect_register(0, control, 64'h0000_0105, 64'hC000_010F, "TX_CTRL after enable");
      expect_register(0, control + 8, 0, 64'hFFF, "TX_HEAD after enable");
      for (int i = 0; i < 2; i++) env.write_descriptor(0, base, i, buffers[2 + i], 300);
      env.ring_tail(q, 1, 2);
      env.wait_quiet(40000);
      env.check_all();
      expect_register(0, control + 8, 2, 64'hFFF, "TX_HEAD after the two frames");
      master_report();
    endtask

    // =========================================================================
    // bme_fault_record
    // =========================================================================

    // With the PF's Bus Master Enable clear, a TX descriptor of VF 1 whose
    // buffer is not mapped fails. Its fault record is dropped and counted as
    // for a full queue. After the set, a second fault is recorded.
    task bme_fault_record();
      int q = 4;
      bit [63:0] base;
      bit [63:0] unmapped = 64'h0000_0000_7000_0000;
      byte unsigned records[$][$];
      longint unsigned cleared;
      longint unsigned order;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      master_watch();
      base = env.ring_memory(1, ring_iova, 5);
      env.queue_assign(q, 1, 0);
      env.ring_setup(q, 1, base, 5, 1, 1);
      env.flush_writes();

      // Clear, then the faulting descriptor
      env.cfg_write(0, 12'h004, CMD_PF_NO_MASTER);
      cleared = env.cfg_arrival;
      wait_until(cleared + BME_EVENT_DELAY);
      order = next_link_order();
      env.write_descriptor(1, base, 0, unmapped, 300);
      env.ring_tail(q, 1, 1);
      env.wait_quiet(40000);
      env.wait_cycles(BME_HELD_WAIT);
      fault_records(order, records);
      hep_check::equal(records.size(), 0, "fault records written while the PF's Bus Master Enable is clear");
      expect_register(0, 20'h30018, 0, 64'hFFF, "FQ_TAIL while the PF's Bus Master Enable is clear");
      expect_fq_status(1, 1, "after a fault while the PF's Bus Master Enable is clear");
      env.check_all();

      // Set again: the next fault is recorded
      env.cfg_write(0, 12'h004, CMD_PF_MASTER);
      env.write_descriptor(1, base, 1, unmapped + 64'h1000, 300);
      env.ring_tail(q, 1, 2);
      env.wait_quiet(40000);
      env.wait_cycles(500);
      env.check_all();
      expect_register(0, 20'h30018, 1, 64'hFFF, "FQ_TAIL after a fault with Bus Master Enable set");
      expect_fq_status(1, 1, "after a fault with Bus Master Enable set");
      master_report();
    endtask

    // =========================================================================
    // bme_inv_record
    // =========================================================================

    // Whole-function invalidations of VF 1 and of function 0 are queued while
    // the PF's Bus Master Enable is clear. Their records wait until it is set.
    task bme_inv_record();
      bit [63:0] record_vf;
      bit [63:0] record_pf;
      bit [31:0] cookie_vf = 32'hB0E1_0001;
      bit [31:0] cookie_pf = 32'hB0E1_0000;
      longint unsigned cleared;
      longint unsigned set_cycle;
      int index_vf;
      int index_pf;

      bring_up(2);
      vf_up(1);
      master_watch();
      record_vf = env.host.alloc(64, 64);
      record_pf = env.host.alloc(64, 64);

      env.cfg_write(0, 12'h004, CMD_PF_NO_MASTER);
      cleared = env.cfg_arrival;
      wait_until(cleared + BME_EVENT_DELAY);
      env.invalidate(1, 2, 0, 0, cookie_vf, record_vf);
      env.invalidate(0, 2, 0, 0, cookie_pf, record_pf);
      env.wait_cycles(BME_HELD_WAIT);
      hep_check::ok(env.record_write(record_vf, cookie_vf) < 0,
                    "completion record of VF 1 written while the PF's Bus Master Enable is clear");
      hep_check::ok(env.record_write(record_pf, cookie_pf) < 0,
                    "completion record of function 0 written while the PF's Bus Master Enable is clear");

      // Set again: both records leave
      env.cfg_write(0, 12'h004, CMD_PF_MASTER);
      set_cycle = env.cfg_arrival;
      env.wait_record(record_vf, cookie_vf, RECORD_BOUND + BME_RECORD_SLACK, index_vf);
      env.wait_record(record_pf, cookie_pf, RECORD_BOUND + BME_RECORD_SLACK, index_pf);
      env.wait_cycles(BME_HELD_WAIT);
      hep_check::equal(messages_to(record_vf, 0) + messages_to(record_pf, 0), 2,
                       "completion records written in all");
      if (index_vf >= 0 && index_pf >= 0)
        $display("bme_inv_record: records written at %0d and %0d cycles from the Bus Master Enable set",
                 longint'(env.host.writes[index_vf].cycle) - longint'(set_cycle),
                 longint'(env.host.writes[index_pf].cycle) - longint'(set_cycle));
      master_report();
    endtask

    // =========================================================================
    // bme_walk_level
    // =========================================================================

    // VF 1 walks three levels for its RX ring page, with table reads answered
    // after 1,500 cycles. Its Bus Master Enable is cleared 20 cycles after the
    // first table read leaves. The walk reads no further level and ends with
    // the fault of reason 5.
    task bme_walk_level();
      int q = 5;
      bit [63:0] base;
      bit [19:0] control = pair_block(q) + 20'h08;
      bit [63:0] value;
      byte unsigned records[$][$];
      longint unsigned order;
      longint unsigned cleared;
      longint unsigned first_read = 0;
      longint unsigned start;
      int read_mark;
      int late_reads = 0;
      int vf_records = 0;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1, 3);
      master_watch();
      env.responder.latency = BME_WALK_LATENCY;
      env.responder.jitter = 0;
      base = env.ring_memory(1, ring_iova, 4);
      env.queue_assign(q, 1, 0);
      env.ring_setup(q, 0, base, 4, 1, 0);
      for (int i = 0; i < 4; i++) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 4096;
        void'(env.tables[1].map_buffer(buffer, 2048));
        env.write_descriptor(1, base, i, buffer, 2048);
      end
      env.flush_writes();

      // First table read of the walk, then the clear
      order = next_link_order();
      read_mark = env.monitor.read_log.size();
      env.ring_tail(q, 0, 4);
      start = env.vif.cycle;
      while (first_read == 0 && env.vif.cycle < start + BME_HELD_WAIT) begin
        for (int i = read_mark; i < env.monitor.read_log.size() && first_read == 0; i++)
          if (table_read(1, env.monitor.read_log[i])) first_read = env.monitor.read_log[i].cycle;
        if (first_read == 0) env.wait_cycles(1);
      end
      if (!hep_check::ok(first_read != 0, "no table read of VF 1 after the RX TAIL write")) return;
      wait_until(first_read + BME_WALK_CLEAR_DELAY);
      env.cfg_write(1, 12'h004, 0);
      cleared = env.cfg_arrival;
      env.wait_cycles(BME_WALK_WAIT);

      foreach (env.monitor.read_log[i])
        if (i >= read_mark && table_read(1, env.monitor.read_log[i]) &&
            env.monitor.read_log[i].cycle >= cleared + MASTER_READ_CUTOFF + MASTER_DRAIN_CYCLES) begin
          late_reads++;
          $display("bme_walk_level: table read of VF 1 at %h at W + %0d",
                   env.monitor.read_log[i].address, env.monitor.read_log[i].cycle - cleared);
        end
      hep_check::equal(late_reads, 0, "table reads of VF 1 after its Bus Master Enable cut-off");

      // Fault of reason 5 for the ring page
      fault_records(order, records);
      foreach (records[r]) if (records[r][8] == 1) begin
        bit [63:0] iova;
        for (int b = 0; b < 8; b++) iova[8*b +: 8] = records[r][b];
        vf_records++;
        hep_check::equal(records[r][9], XL_VF_DISABLED, "fault record reason of the cut walk");
        hep_check::equal(iova[63:12], base[63:12], "fault record IOVA page of the cut walk");
      end
      hep_check::equal(vf_records, 1, "fault records of VF 1 for the cut walk");
      env.mmio_read(0, control, value);
      $display("bme_walk_level: RX_CTRL %h after the cut walk", value[31:0]);
      master_report();
    endtask

    // =========================================================================
    // bme_tx_queue
    // =========================================================================

    // Four 9,000-byte frames of VF 1 (A) and two of VF 2 (B), with non-posted
    // credits returned slowly. A sends on port 1 and B on port 0, because B's
    // second frame otherwise waits for room that A's frames hold. Once both
    // second frames have read, the host keeps its credits, so the rest of
    // their reads queue. B then loses Bus Master Enable and the credits come
    // back. B's reads that waited must be dropped, B's frames fail with
    // status 2, and A's frames are sent whole.
    //
    // B's writebacks need its Bus Master Enable, so the bit is set again at
    // W + BME_QUEUE_SET. B's reads that left before the freeze are answered
    // only after BME_QUEUE_SLOW cycles, so its frames still wait for them
    // then, and still fail.
    task bme_tx_queue();
      int queue[2] = '{4, 5};
      int func[2] = '{1, 2};
      int frames[2] = '{4, 2};
      int frame_reads = (BME_QUEUE_FRAME + 511) / 512;
      bit [63:0] base[2];
      bit [63:0] first_phys[2][4];
      longint unsigned cleared;
      longint unsigned returned;
      longint unsigned set_cycle;
      longint unsigned start;
      int read_mark;
      int late_reads = 0;
      bit seen[2];

      env.credits.capacity[CREDIT_NPH] = 2;
      env.credits.capacity[CREDIT_NPD] = 2;
      env.credits.return_delay_min = 40;
      env.credits.return_delay_max = 60;
      bring_up(2);
      master_watch();
      env.responder.latency = BME_QUEUE_LATENCY;
      env.mmio_write(0, 20'h98000 + 20'(8 * func[0]), 1);
      for (int s = 0; s < 2; s++) begin
        int f = func[s];
        vf_up(f);
        base[s] = env.ring_memory(f, ring_iova + 64'(f) * 64'h1_0000, 4);
        env.queue_assign(queue[s], f, 0);
        env.ring_setup(queue[s], 1, base[s], 4, 0, 0);
        for (int i = 0; i < frames[s]; i++) begin
          bit [63:0] buffer = buffer_iova + 64'(f) * 64'h100_0000 + 64'(i) * 64'h4000 + 64'h40;
          bit [63:0] phys = env.tables[f].map_buffer(buffer, BME_QUEUE_FRAME, 1, 0);
          for (int b = 0; b < BME_QUEUE_FRAME; b++) env.host.write8(phys + b, 8'(b * 3 + 16 * f + i));
          if (f == 2) env.responder.slow_range(phys, BME_QUEUE_FRAME, BME_QUEUE_SLOW);
          first_phys[s][i] = phys;
          env.write_descriptor(f, base[s], i, buffer, BME_QUEUE_FRAME);
        end
      end
      env.flush_writes();

      // Both second frames reading, then the credits kept
      read_mark = env.monitor.read_log.size();
      for (int s = 0; s < 2; s++) env.ring_tail(queue[s], 1, frames[s]);
      start = env.vif.cycle;
      seen = '{0, 0};
      while (!(seen[0] && seen[1]) && env.vif.cycle < start + BME_QUEUE_WAIT) begin
        env.wait_cycles(1);
        for (int s = 0; s < 2; s++)
          if (reads_of(first_phys[s][1], BME_QUEUE_FRAME, read_mark) > 0) seen[s] = 1;
      end
      if (!hep_check::ok(seen[0] && seen[1], $sformatf("no buffer read of both second frames within %0d cycles",
                                                       BME_QUEUE_WAIT)))
        return;
      env.credits.starve(CREDIT_NPH, 1);
      env.credits.starve(CREDIT_NPD, 1);
      start = env.vif.cycle;
      while (env.credits.limit[CREDIT_NPH] != env.credits.consumed[CREDIT_NPH] &&
             env.vif.cycle < start + BME_HELD_WAIT)
        env.wait_cycles(1);
      hep_check::equal(env.credits.limit[CREDIT_NPH] - env.credits.consumed[CREDIT_NPH], 0,
                       "non-posted header credits left after the freeze");
      env.wait_cycles(100);
      for (int s = 0; s < 2; s++) begin
        string counts = "";
        int total = 0;
        for (int i = 0; i < frames[s]; i++) begin
          int count = reads_of(first_phys[s][i], BME_QUEUE_FRAME, read_mark);
          counts = {counts, $sformatf(" %0d", count)};
          total += count;
        end
        $display("bme_tx_queue: frame reads of %s before the freeze:%s", s ? "B" : "A", counts);
        hep_check::ok(total < frames[s] * frame_reads,
                      $sformatf("frames of %s read whole before the freeze", s ? "B" : "A"));
      end

      // Clear of B, credits back, set of B
      env.cfg_write(2, 12'h004, 0);
      cleared = env.cfg_arrival;
      foreach (env.model.tx_ring[queue[1]].used[i]) begin
        hep_outcome outcome = env.model.tx_ring[queue[1]].used[i];
        if (outcome.kind != OUT_TX_SENT) continue;
        outcome.kind = OUT_TX_FAILED;
        outcome.wb_status = DESC_ST_XLATE;
        outcome.wb_length = 0;
        outcome.frame = null;
        outcome.counter = CNT_TX_ERROR;
        env.model.counters[2][CNT_TX_SENT]--;
        env.model.counters[2][CNT_TX_ERROR]++;
      end
      wait_until(cleared + BME_QUEUE_RETURN);
      env.credits.starve(CREDIT_NPH, 0);
      env.credits.starve(CREDIT_NPD, 0);
      returned = env.vif.cycle;
      wait_until(cleared + BME_QUEUE_SET);
      $display("bme_tx_queue: %0d reads of B at the host when its Bus Master Enable is set again",
               env.responder.pending_for(2));
      env.cfg_write(2, 12'h004, CMD_VF_MASTER);
      set_cycle = env.cfg_arrival;
      env.wait_quiet(40000);

      // B reads nothing more, and its frames fail
      foreach (env.monitor.read_log[i]) begin
        hep_tlp read = env.monitor.read_log[i];
        if (read.requester_id[7:0] != 2 || read.cycle < cleared) continue;
        late_reads++;
        $display("bme_tx_queue: MRd of B at %h, %0d DW, at W + %0d (credits back at W + %0d, set at W + %0d)",
                 read.address, read.length, read.cycle - cleared, returned - cleared, set_cycle - cleared);
      end
      hep_check::equal(late_reads, 0, "reads of B after its Bus Master Enable clear");
      for (int i = 0; i < frames[1]; i++) begin
        bit [63:0] slot = phys_of(2, base[1] + 16 * i);
        int written = last_write_in(slot, 16, 0);
        if (written >= 0)
          $display("bme_tx_queue: B's descriptor %0d written back at W + %0d with status %0d",
                   i, longint'(env.host.writes[written].cycle) - longint'(cleared), env.host.read8(slot + 10));
        hep_check::equal(env.host.read8(slot + 11) & 8'h01, 1, $sformatf("done bit of B's descriptor %0d", i));
        hep_check::equal(env.host.read8(slot + 10), DESC_ST_XLATE, $sformatf("status of B's descriptor %0d", i));
      end
      env.check_all();
      expect_register(0, pair_block(queue[0]) + 20'h30, frames[0], 64'hFFF, "TX_HEAD of A");
      expect_register(0, pair_block(queue[1]) + 20'h30, frames[1], 64'hFFF, "TX_HEAD of B");
      master_report();
    endtask

    // =========================================================================
    // bme_walk_shown
    // =========================================================================

    // A walk of three levels per VF, table reads answered after 1,500 cycles.
    // The last VF walks undisturbed and gives the spacing of the first two
    // table reads at the port. Every other VF loses Bus Master Enable so that
    // the clear arrives BME_SHOWN_OFFSETS cycles before its second table read
    // would leave. The second read may leave or be dropped, but the walk must
    // end with one fault of reason 5, and no table read may leave after the
    // read cut-off and its drain.
    task bme_walk_shown();
      int sweep = $size(BME_SHOWN_OFFSETS);
      int calibration = sweep + 1;
      bit [63:0] base[int];
      byte unsigned records[$][$];
      longint unsigned order;
      longint unsigned spacing;
      longint unsigned lag;
      longint unsigned first_read;
      longint unsigned second_read;
      longint unsigned call;

      bring_up(calibration);
      env.fault_queue_setup();
      for (int v = 1; v <= calibration; v++) begin
        int q = 4 + v;
        vf_up(v, 3);
        base[v] = env.ring_memory(v, ring_iova, 4);
        env.queue_assign(q, v, 0);
        env.ring_setup(q, 0, base[v], 4, 1, 0);
        for (int i = 0; i < 4; i++) begin
          bit [63:0] buffer = buffer_iova + 64'(i) * 4096;
          void'(env.tables[v].map_buffer(buffer, 2048));
          env.write_descriptor(v, base[v], i, buffer, 2048);
        end
      end
      master_watch();
      env.responder.latency = BME_WALK_LATENCY;
      env.responder.jitter = 0;
      env.flush_writes();

      // Spacing of the first two table reads, and the arrival lag of a CfgWr0
      shown_table_reads(calibration, first_read, second_read);
      if (!hep_check::ok(first_read != 0 && second_read != 0,
                         "two table reads of the undisturbed walk")) return;
      spacing = second_read - first_read;
      call = env.vif.cycle;
      env.cfg_write(calibration, 12'h004, CMD_VF_MASTER);
      lag = env.cfg_arrival - call;
      env.wait_quiet(40000);
      $display("bme_walk_shown: table reads %0d cycles apart, CfgWr0 arrives %0d cycles after its call",
               spacing, lag);

      // One VF per offset
      for (int v = 1; v <= sweep; v++) begin
        int offset = BME_SHOWN_OFFSETS[v - 1];
        int read_mark = env.monitor.read_log.size();
        int late_reads = 0;
        int faults = 0;
        longint unsigned cleared;
        longint second = -1;
        order = next_link_order();
        env.ring_tail(4 + v, 0, 4);
        first_read = 0;
        call = env.vif.cycle;
        while (first_read == 0 && env.vif.cycle < call + BME_HELD_WAIT) begin
          env.wait_cycles(1);
          for (int i = read_mark; i < env.monitor.read_log.size() && first_read == 0; i++)
            if (table_read(v, env.monitor.read_log[i])) first_read = env.monitor.read_log[i].cycle;
        end
        if (!hep_check::ok(first_read != 0, $sformatf("no table read of VF %0d", v))) continue;
        wait_until(first_read + spacing - offset - lag);
        env.cfg_write(v, 12'h004, 0);
        cleared = env.cfg_arrival;
        env.wait_cycles(BME_WALK_WAIT);

        foreach (env.monitor.read_log[i]) begin
          hep_tlp read = env.monitor.read_log[i];
          if (i < read_mark || !table_read(v, read) || read.cycle <= first_read) continue;
          if (second < 0) second = read.cycle;
          if (read.cycle >= cleared + MASTER_READ_CUTOFF + MASTER_DRAIN_CYCLES) late_reads++;
        end
        fault_records(order, records);
        foreach (records[r]) if (records[r][8] == v) begin
          bit [63:0] iova;
          for (int b = 0; b < 8; b++) iova[8*b +: 8] = records[r][b];
          faults++;
          hep_check::equal(records[r][9], XL_VF_DISABLED, $sformatf("fault reason of the cut walk of VF %0d", v));
          hep_check::equal(iova[63:12], base[v][63:12], $sformatf("fault IOVA page of the cut walk of VF %0d", v));
        end
        $display("bme_walk_shown: VF %0d, clear %0d cycles before the expected read, W = %0d, second read %s, %0d fault records",
                 v, offset, cleared,
                 (second >= 0) ? $sformatf("at W + %0d", second - longint'(cleared)) : "not sent", faults);
        // A read already on the link at W + 1 to W + 4 shows that the clear was placed as planned
        if (offset <= 4)
          hep_check::equal(second - longint'(cleared), offset,
                           $sformatf("second table read of VF %0d against the clear", v));
        hep_check::equal(late_reads, 0, $sformatf("table reads of VF %0d after the read cut-off and drain", v));
        hep_check::equal(faults, 1, $sformatf("fault records of VF %0d for the cut walk", v));
      end
      master_report();
    endtask

    // First two table reads of the walk of VF v after its RX TAIL write
    task shown_table_reads(int v, output longint unsigned first_read, output longint unsigned second_read);
      int read_mark = env.monitor.read_log.size();
      longint unsigned start = env.vif.cycle;
      first_read = 0;
      second_read = 0;
      env.ring_tail(4 + v, 0, 4);
      while (second_read == 0 && env.vif.cycle < start + BME_WALK_WAIT) begin
        env.wait_cycles(1);
        for (; read_mark < env.monitor.read_log.size(); read_mark++)
          if (table_read(v, env.monitor.read_log[read_mark])) begin
            if (first_read == 0) first_read = env.monitor.read_log[read_mark].cycle;
            else if (second_read == 0) second_read = env.monitor.read_log[read_mark].cycle;
          end
      end
    endtask

    // An MRd of function f into a page that holds its tables
    function bit table_read(int f, hep_tlp read);
      if (read.requester_id[7:0] != f) return 0;
      foreach (env.tables[f].table_pages[p])
        if ((read.address & ~64'hFFF) == env.tables[f].table_pages[p]) return 1;
      return 0;
    endfunction

    // =========================================================================
    // bme_random
    // =========================================================================

    // Frames sent to a function, and the windows of its Bus Master Enable
    // clears as the configuration writes arrived
    hep_frame        bme_rx_frames[BME_RANDOM_FUNCS][$];
    hep_frame        bme_tx_frames[BME_RANDOM_FUNCS][$];
    longint unsigned bme_clear_at[BME_RANDOM_FUNCS][$];
    longint unsigned bme_set_at[BME_RANDOM_FUNCS][$];
    bit [63:0]       bme_rx_phys[BME_RANDOM_FUNCS][BME_RANDOM_POSTED];
    bit [63:0]       bme_rx_base[BME_RANDOM_FUNCS];
    bit [63:0]       bme_tx_base[BME_RANDOM_FUNCS];
    int              bme_tx_tail[BME_RANDOM_FUNCS];
    int              bme_tx_count[BME_RANDOM_FUNCS];
    int              bme_rx_room[BME_RANDOM_FUNCS];
    bit              bme_rx_used[BME_RANDOM_FUNCS][int];
    int              bme_delivered_count[BME_RANDOM_FUNCS];
    int              bme_recoveries;
    bit              bme_traffic_done;

    function bit [63:0] bme_slot_phys(int f, bit [63:0] base, int index);
      return (f == 0) ? base + 16 * index : phys_of(f, base + 16 * index);
    endfunction

    task bme_random_setup();
      for (int f = 0; f < BME_RANDOM_FUNCS; f++) begin
        int q = BME_RANDOM_FIRST_Q + f;
        bit [63:0] rx_iova = ring_iova + 64'(f) * 64'h1_0000;
        bit [63:0] tx_iova = rx_iova + 64'h8000;
        if (f > 0) vf_up(f, 2 + $urandom_range(1));
        else env.msix_setup(0, 1);
        for (int port = 0; port < NUM_PORTS; port++) env.instance_map(port, 100 + f, f);
        env.default_action(f, ACT_DELIVER, 0);
        env.queue_assign(q, f, 0);
        bme_rx_base[f] = env.ring_memory(f, rx_iova, BME_RANDOM_RING_LOG);
        bme_tx_base[f] = env.ring_memory(f, tx_iova, BME_RANDOM_RING_LOG);
        env.ring_setup(q, 0, bme_rx_base[f], BME_RANDOM_RING_LOG, 1, 1);
        env.ring_setup(q, 1, bme_tx_base[f], BME_RANDOM_RING_LOG, 1, 1);
        for (int i = 0; i < BME_RANDOM_POSTED; i++) begin
          bit [63:0] buffer = buffer_iova + 64'(f) * 64'h100_0000 + 64'(i) * 4096;
          bme_rx_phys[f][i] = (f == 0) ? env.host.alloc(4096, 4096) : env.tables[f].map_buffer(buffer, 2048);
          master_rx_buffer(f, bme_rx_phys[f][i], 2048);
        end
        bme_post_rx(f);
        bme_tx_tail[f] = 0;
        bme_tx_count[f] = 0;
        bme_delivered_count[f] = 0;
      end
      env.flush_writes();
    endtask

    function bit [63:0] bme_rx_buffer(int f, int index);
      return (f == 0) ? bme_rx_phys[f][index] : buffer_iova + 64'(f) * 64'h100_0000 + 64'(index) * 4096;
    endfunction

    task bme_post_rx(int f);
      for (int i = 0; i < BME_RANDOM_POSTED; i++)
        env.write_descriptor(f, bme_rx_base[f], i, bme_rx_buffer(f, i), 2048);
      env.ring_tail(BME_RANDOM_FIRST_Q + f, 0, BME_RANDOM_POSTED);
      bme_rx_room[f] = BME_RANDOM_POSTED - 8;
    endtask

    // One TX frame of f, byte 0 the function and bytes 1 to 4 a sequence number
    task bme_post_tx(int f);
      int q = BME_RANDOM_FIRST_Q + f;
      int index = bme_tx_tail[f];
      int count = bme_tx_count[f];
      int length = 64 + $urandom_range(960);
      bit [63:0] buffer = buffer_iova + 64'(f) * 64'h100_0000 + 64'h80_0000 + 64'(count) * 4096;
      bit [63:0] phys;
      hep_frame frame = new();
      if (index >= BME_RANDOM_POSTED) return;
      phys = (f == 0) ? env.host.alloc(4096, 4096) : env.tables[f].map_buffer(buffer, 4096, 1, 0);
      if (f == 0) buffer = phys;
      bme_tx_count[f]++;
      for (int b = 0; b < length; b++) begin
        byte unsigned value = (b == 0) ? 8'(f) : (b < 5) ? 8'(count >> (8 * (b - 1))) : 8'($urandom);
        frame.bytes.push_back(value);
        env.host.write8(phys + b, value);
      end
      bme_tx_frames[f].push_back(frame);
      env.write_descriptor(f, bme_tx_base[f], index, buffer, length);
      bme_tx_tail[f]++;
      env.ring_tail(q, 1, bme_tx_tail[f]);
    endtask

    task bme_rx_traffic();
      while (!bme_traffic_done) begin
        int f = $urandom_range(BME_RANDOM_FUNCS - 1);
        int port = $urandom_range(NUM_PORTS - 1);
        hep_frame frame = hep_frame::udp4(64 + $urandom_range(1400), 12'(100 + f),
                                          32'h0A00_0000 + $urandom, 32'h0A00_0002,
                                          16'($urandom), 16'd2000);
        if (bme_rx_room[f] > 0) begin
          env.mac_rx[port].send(frame);
          bme_rx_frames[f].push_back(frame);
          bme_rx_room[f]--;
        end
        env.wait_cycles(100 + $urandom_range(300));
      end
    endtask

    task bme_tx_traffic();
      while (!bme_traffic_done) begin
        bme_post_tx($urandom_range(BME_RANDOM_FUNCS - 1));
        env.wait_cycles(300 + $urandom_range(700));
      end
    endtask

    // Clears and sets of random functions, PF included, one at a time
    task bme_events(longint unsigned stop);
      while (env.vif.cycle < stop) begin
        int f = $urandom_range(BME_RANDOM_FUNCS - 1);
        env.wait_cycles(500 + $urandom_range(2500));
        env.cfg_write(f, 12'h004, (f == 0) ? CMD_PF_NO_MASTER : 0);
        bme_clear_at[f].push_back(env.cfg_arrival);
        env.wait_cycles(200 + $urandom_range(2800));
        env.cfg_write(f, 12'h004, (f == 0) ? CMD_PF_MASTER : CMD_VF_MASTER);
        bme_set_at[f].push_back(env.cfg_arrival);
        env.wait_cycles(BME_EVENT_DELAY);
        bme_recover(f);
      end
    endtask

    // A ring stopped by a failed descriptor read or writeback is disabled,
    // waited idle and enabled afresh, as software does. The RX descriptors
    // written back so far are counted before the ring is posted again.
    task bme_recover(int f);
      int q = BME_RANDOM_FIRST_Q + f;
      for (int tx = 0; tx < 2; tx++) begin
        bit [19:0] control = pair_block(q) + (tx ? 20'h28 : 20'h08);
        bit [63:0] value;
        longint unsigned start;
        env.mmio_read(0, control, value);
        if (!value[31]) continue;
        env.mmio_write(0, control, 64'h0101_0000 | BME_RANDOM_RING_LOG);
        start = env.vif.cycle;
        do env.mmio_read(0, control, value);
        while (value[30] && env.vif.cycle < start + BME_BUSY_WAIT);
        if (!hep_check::ok(!value[30], $sformatf("busy of the stopped %s ring of function %0d still set after %0d cycles",
                                                 tx ? "TX" : "RX", f, BME_BUSY_WAIT)))
          continue;
        bme_recoveries++;
        if (!tx) bme_delivered_count[f] += bme_delivered(f);
        env.mmio_write(0, control, 64'h0101_0100 | BME_RANDOM_RING_LOG);
        if (tx) bme_tx_tail[f] = 0;
        else bme_post_rx(f);
      end
    endtask

    // Waits until nothing is written to the host or sent on a port for a while
    task bme_settle();
      longint unsigned start = env.vif.cycle;
      longint unsigned last_change = env.vif.cycle;
      int seen = -1;
      while (env.vif.cycle < last_change + BME_SETTLE_QUIET && env.vif.cycle < start + BME_SETTLE_LIMIT) begin
        int now = env.host.writes.size() + env.mac_tx[0].received.size() + env.mac_tx[1].received.size();
        if (now != seen || env.mac_rx[0].busy() || env.mac_rx[1].busy() ||
            env.responder.pending.size() > 0) begin
          seen = now;
          last_change = env.vif.cycle;
        end
        env.wait_cycles(16);
      end
      hep_check::ok(env.vif.cycle < start + BME_SETTLE_LIMIT,
                    $sformatf("traffic still moving %0d cycles after the last event", BME_SETTLE_LIMIT));
    endtask

    // Frames whose start falls inside a clear window must count as VF
    // disabled, and only frames that start in a clear window, or are still in
    // flight at its start, may do so
    function void bme_disabled_bounds(int f, output int must, output int may);
      must = 0;
      may = 0;
      foreach (bme_rx_frames[f][i]) begin
        longint sof = longint'(bme_rx_frames[f][i].sof_cycle);
        bit in_window = 0;
        bit near = 0;
        foreach (bme_clear_at[f][w]) begin
          longint cleared = longint'(bme_clear_at[f][w]);
          longint set_cycle = (w < bme_set_at[f].size()) ? longint'(bme_set_at[f][w]) : longint'(NEVER);
          if (sof >= cleared + BME_VERDICT_SLACK && sof + BME_VERDICT_SLACK < set_cycle) in_window = 1;
          if (sof + BME_FRAME_LIFETIME >= cleared && sof < set_cycle + BME_VERDICT_SLACK) near = 1;
        end
        must += in_window;
        may += near;
      end
    endfunction

    // Status-0 writebacks in the RX ring of f, each matched once to a frame sent to f
    function int bme_delivered(int f);
      int count = 0;
      for (int i = 0; i < BME_RANDOM_POSTED; i++) begin
        bit [63:0] slot = bme_slot_phys(f, bme_rx_base[f], i);
        byte unsigned wb[$];
        byte unsigned bytes[$];
        int found = -1;
        env.host.read_bytes(slot, 16, wb);
        if (!wb[11][0] || wb[10] != DESC_ST_OK) continue;
        count++;
        env.host.read_bytes(bme_rx_phys[f][i], int'({wb[9], wb[8]}), bytes);
        foreach (bme_rx_frames[f][k])
          if (!bme_rx_used[f].exists(k) && bme_rx_frames[f][k].same_bytes(bytes)) begin
            found = k;
            break;
          end
        if (hep_check::ok(found >= 0, $sformatf("RX descriptor %0d of function %0d holds %0d bytes of no frame sent to it once",
                                               i, f, bytes.size())))
          bme_rx_used[f][found] = 1;
      end
      return count;
    endfunction

    // MAC frames of f, each matched once to a TX frame that f posted
    function int bme_sent(int f);
      int count = 0;
      bit used[int];
      for (int p = 0; p < NUM_PORTS; p++)
        foreach (env.mac_tx[p].received[r]) begin
          hep_frame seen = env.mac_tx[p].received[r];
          int found = -1;
          if (seen.bytes.size() == 0 || seen.bytes[0] != f) continue;
          count++;
          foreach (bme_tx_frames[f][k])
            if (!used.exists(k) && bme_tx_frames[f][k].same_bytes(seen.bytes)) begin
              found = k;
              break;
            end
          if (hep_check::ok(found >= 0, $sformatf("port %0d sent a frame of function %0d, %0d bytes, that it did not post once",
                                                 p, f, seen.bytes.size())))
            used[found] = 1;
        end
      return count;
    endfunction

    task bme_random();
      int ready_percent = 100;
      longint unsigned stop;

      void'($value$plusargs("TX_READY=%d", ready_percent));
      bring_up(BME_RANDOM_FUNCS - 1);
      env.fault_queue_setup();
      env.responder.latency = 20;
      env.responder.jitter = 100;
      env.monitor.ready_percent = ready_percent;
      master_watch();
      bme_random_setup();

      // Traffic and events
      bme_traffic_done = 0;
      stop = env.vif.cycle + BME_RANDOM_CYCLES;
      fork
        bme_rx_traffic();
        bme_tx_traffic();
      join_none
      bme_events(stop);
      bme_traffic_done = 1;
      env.wait_mac_idle(100);
      bme_settle();

      // Accounting per function
      for (int f = 0; f < BME_RANDOM_FUNCS; f++) begin
        longint unsigned values[NUM_COUNTERS];
        longint unsigned received = 0;
        int must;
        int may;
        bit done;
        int delivered = bme_delivered_count[f] + bme_delivered(f);
        int sent = bme_sent(f);
        bit [63:0] rx_control;
        bit [63:0] tx_control;
        bme_disabled_bounds(f, must, may);
        env.mmio_read(0, pair_block(BME_RANDOM_FIRST_Q + f) + 20'h08, rx_control);
        env.mmio_read(0, pair_block(BME_RANDOM_FIRST_Q + f) + 20'h28, tx_control);
        env.snapshot(f, values, done);
        if (!done) continue;
        for (int c = 0; c < NUM_COUNTERS; c++)
          if (c != CNT_TX_SENT && c != CNT_TX_ERROR) received += values[c];
        $display("bme_random: function %0d, %0d clears, %0d frames in, %0d delivered, %0d VF disabled (%0d to %0d allowed), %0d no descriptor, %0d of %0d TX frames sent, RX_CTRL %h, TX_CTRL %h",
                 f, bme_clear_at[f].size(), bme_rx_frames[f].size(), values[CNT_RX_DELIVERED],
                 values[CNT_DROP_VF_DISABLED], must, may, values[CNT_DROP_NO_DESC], values[CNT_TX_SENT],
                 bme_tx_frames[f].size(), rx_control[31:0], tx_control[31:0]);
        hep_check::equal(received, bme_rx_frames[f].size(),
                         $sformatf("RX outcomes counted on row %0d", f));
        hep_check::ok(values[CNT_DROP_VF_DISABLED] >= must && values[CNT_DROP_VF_DISABLED] <= may,
                      $sformatf("VF disabled of row %0d reads %0d, and the clears allow %0d to %0d",
                                f, values[CNT_DROP_VF_DISABLED], must, may));
        hep_check::equal(values[CNT_RX_DELIVERED], delivered,
                         $sformatf("RX delivered of row %0d against its status-0 writebacks", f));
        hep_check::equal(values[CNT_TX_SENT], sent, $sformatf("TX sent of row %0d against its frames on the ports", f));
      end
      $display("bme_random: %0d rings started afresh after a stop", bme_recoveries);
      master_report();
    endtask
