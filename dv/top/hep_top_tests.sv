// =============================================================================
// hep_top_tests.sv : directed and random top-level tests
// =============================================================================

package hep_top_tests_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import hep_pkg::*;
  import hep_env_pkg::*;

  class hep_top_tests;

    hep_env       env;
    hep_coverage  coverage;
    bit [63:0]    ring_iova = 64'h0000_0000_0010_0000;
    bit [63:0]    buffer_iova = 64'h0000_0000_0020_0000;

    // Stops a join_none loop of a test. It is a member because Verilator
    // hands a task's automatic variable to a join_none branch as a copy taken
    // at the fork, so a flag of the task would never stop the loop.
    bit           background_stop;

    function new(hep_env env);
      this.env = env;
      coverage = new();
    endfunction

    task run(string name);
      case (name)
        "enum_basic":        enum_basic();
        "rx_one_vf":         rx_one_vf();
        "forward":           forward();
        "drops":             drops();
        "tx_one_vf":         tx_one_vf();
        "desc_single":       desc_single();
        "reset_mid_traffic": reset_mid_traffic();
        "backpressure":      backpressure();
        "burst_min_frames":  burst_min_frames();
        default: begin
          bit known;
          run_more(name, known);
          if (!known) run_load(name, known);
          if (!known) run_rate(name, known);
          if (!known) run_txrate(name, known);
          if (!known) run_random(name, known);
          if (!known) run_reset(name, known);
          if (!known) run_flr(name, known);
          if (!known) run_probe(name, known);
          if (!known) run_errors(name, known);
          if (!known) run_edges(name, known);
          if (!known) run_egress(name, known);
          if (!known) run_bus_master(name, known);
          if (!known) run_withdrawn(name, known);
          if (!known) run_flr_walk(name, known);
          if (!known) run_cfg_edges(name, known);
          if (!known) hep_check::fail($sformatf("unknown test %s", name));
        end
      endcase
      sample_coverage();
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    function void sample_coverage();
      foreach (env.model.outcomes[i])
        if (env.model.outcomes[i].frame != null &&
            env.model.outcomes[i].kind inside {OUT_FORWARD, OUT_DELIVER, OUT_DROP})
          coverage.sample_outcome(env.model.outcomes[i]);
      foreach (env.responder.reads_by_parts[parts]) coverage.sample_split(parts);
      for (int k = 0; k < 6; k += 2)
        if (env.credits.stall_cycles[k] > 0) coverage.sample_credit_stall(k);
    endfunction

    task bring_up(int num_vfs);
      env.reset();
      env.enumerate(num_vfs);
      env.enable_function(0);
    endtask

    // VF f with tables of levels, a fault queue and MSI-X vector 1
    task vf_up(int f, int levels = 3);
      env.enable_function(f);
      env.translation_setup(f, levels);
      env.msix_setup(f, 1);
    endtask

    // RX ring of pair q for local queue of f, descriptors of buffer_bytes each
    task rx_ring_up(int f, int q, int local_queue, int size_log, int posted,
                    bit [63:0] ring_base, bit [63:0] buffers, int buffer_bytes);
      bit [63:0] base = env.ring_memory(f, ring_base, size_log);
      env.queue_assign(q, f, local_queue);
      env.ring_setup(q, 0, base, size_log, 1, 1);
      for (int i = 0; i < posted; i++) begin
        bit [63:0] buffer = buffers + 64'(i) * 4096;
        if (f != 0) void'(env.tables[f].map_buffer(buffer, buffer_bytes));
        env.write_descriptor(f, base, i, buffer, buffer_bytes);
      end
      if (posted > 0) env.ring_tail(q, 0, posted);
    endtask

    function flow_key_t udp_key(int f, bit [31:0] source, bit [31:0] destination,
                                bit [15:0] source_port, bit [15:0] destination_port);
      flow_key_t key = '0;
      key.func = 7'(f);
      key.protocol = 8'd17;
      key.src_addr = {96'h0, source};
      key.dst_addr = {96'h0, destination};
      key.src_port = source_port;
      key.dst_port = destination_port;
      return key;
    endfunction

    // Buffer address of a descriptor as written in ring memory
    function bit [63:0] buffer_of(int f, bit [63:0] ring_base, int index);
      walk_result_t slot = hep_page_table::walk(env.host, env.tables[f].root,
                                                env.tables[f].levels, ring_base + 16 * index,
                                                ACCESS_READ, 1);
      return env.host.read64(slot.phys);
    endfunction

    task expect_register(int f, bit [19:0] offset, bit [63:0] expected, bit [63:0] mask,
                         string what);
      bit [63:0] value;
      env.mmio_read(f, offset, value);
      hep_check::equal(value & mask, expected & mask, what);
    endtask

    // =========================================================================
    // enum_basic
    // =========================================================================

    task enum_basic();
      bit [31:0] data;
      bit [2:0] status;
      bit [63:0] value;
      hep_tlp request;
      hep_tlp completion;
      int tag;
      longint unsigned release_cycle;
      longint unsigned sent_before;

      // A configuration read waiting through reset is taken in the first normal cycle
      @(negedge env.vif.clk);
      env.vif.rst_n = 0;
      env.rc.on_reset();
      env.model.reset_all();
      tag = env.rc.allocate_tag();
      request = hep_tlp::config_request(0, 0, {env.bus, 8'h00}, 12'h000, 0, 4'hF,
                                        env.rc.requester_id, 8'(tag));
      env.rc.send(request);
      sent_before = env.rc.sent;
      env.wait_cycles(12);
      env.vif.rst_n = 1;
      env.vif.pcie_link_up = 1;
      release_cycle = env.vif.cycle;
      while (env.rc.sent == sent_before && env.vif.cycle < release_cycle + 64) env.wait_cycles(1);
      // The driver notes acceptance at the falling edge before the edge that
      // takes the beat, so the third edge after release reads as 2 here
      hep_check::equal(env.rc.last_accept_cycle - release_cycle, 2,
                       "cycle of the first request accepted after reset");
      env.rc.wait_completion(tag, env.completion_timeout, completion);
      if (hep_check::ok(completion != null && completion.data.size() == 4,
                        "no 1 DW completion for the first request after reset"))
        hep_check::equal({completion.data[3], completion.data[2], completion.data[1],
                          completion.data[0]}, 32'h0100_ABCD, "PF vendor and device ID");

      // PF header
      env.cfg_write(0, 12'h004, 0);
      env.cfg_expect(0, 12'h000, 32'h0100_ABCD, '1, "vendor and device ID");
      env.cfg_expect(0, 12'h004, 32'h0010_0000, 32'h0010_0000, "capability list status bit");
      env.cfg_expect(0, 12'h008, 32'h0200_0001, '1, "class code and revision");
      env.cfg_expect(0, 12'h00C, 32'h0000_0000, 32'h007F_0000, "header type");
      env.cfg_expect(0, 12'h02C, 32'h0100_ABCD, '1, "subsystem IDs");
      env.cfg_expect(0, 12'h034, 32'h0000_0040, 32'h0000_00FF, "capability pointer");
      env.cfg_expect(0, 12'h03C, 32'h0000_0000, 32'h0000_FF00, "interrupt pin");

      // BAR sizing
      env.cfg_write(0, 12'h010, '1);
      env.cfg_write(0, 12'h014, '1);
      env.cfg_expect(0, 12'h010, 32'hFFF0_0004, '1, "BAR0 size and type");
      env.cfg_expect(0, 12'h014, 32'hFFFF_FFFF, '1, "BAR1 upper half");
      for (int bar = 2; bar < 6; bar++) begin
        env.cfg_write(0, 12'(12'h010 + 4 * bar), '1);
        env.cfg_expect(0, 12'(12'h010 + 4 * bar), 0, '1, $sformatf("BAR%0d", bar));
      end

      // PF capabilities
      env.cfg_expect(0, 12'h040, 32'h0002_8010, 32'h00FF_FFFF, "PCIe capability, version, type");
      env.cfg_expect(0, 12'h044, 32'h1000_0001, 32'h1000_0007, "MPS supported and FLR");
      env.cfg_expect(0, 12'h04C, 32'h0000_0104, 32'h0000_03FF, "link x16 at 16 GT/s");
      env.cfg_expect(0, 12'h080, 32'h001F_0011, 32'h07FF_FFFF, "MSI-X, 32 vectors");
      env.cfg_expect(0, 12'h084, 32'h000F_0000, '1, "MSI-X table");
      env.cfg_expect(0, 12'h088, 32'h000F_8000, '1, "MSI-X PBA");
      env.cfg_expect(0, 12'h100, 32'h1482_0001, '1, "AER version 2");
      env.cfg_expect(0, 12'h148, 32'h1500_000E, 32'hFFF0_FFFF, "ARI");
      env.cfg_expect(0, 12'h14C, 32'h0000_0000, 32'h0000_FF00, "ARI next function");
      env.cfg_expect(0, 12'h150, 32'h0000_0010, 32'hFFF0_FFFF, "SR-IOV");
      env.cfg_expect(0, 12'h15C, 32'h0040_0040, '1, "InitialVFs and TotalVFs");
      env.cfg_expect(0, 12'h164, 32'h0001_0001, '1, "First VF Offset and VF Stride");
      env.cfg_expect(0, 12'h168, 32'h0101_0000, 32'hFFFF_0000, "VF Device ID");
      env.cfg_expect(0, 12'h16C, 32'h0000_0001, '1, "supported page sizes");

      // VF BAR sizing
      env.cfg_write(0, 12'h174, '1);
      env.cfg_write(0, 12'h178, '1);
      env.cfg_expect(0, 12'h174, 32'hFFFF_E004, '1, "VF BAR0 size and type");
      env.cfg_expect(0, 12'h178, 32'hFFFF_FFFF, '1, "VF BAR1 upper half");
      for (int bar = 2; bar < 6; bar++) begin
        env.cfg_write(0, 12'(12'h174 + 4 * bar), '1);
        env.cfg_expect(0, 12'(12'h174 + 4 * bar), 0, '1, $sformatf("VF BAR%0d", bar));
      end

      // NumVFs limit, VF Enable, and a NumVFs write while enabled
      env.cfg_write(0, 12'h160, 100, 4'b0011);
      env.cfg_expect(0, 12'h160, 64, 32'h0000_FFFF, "NumVFs above 64");
      env.enumerate(4);
      env.cfg_expect(0, 12'h160, 4, 32'h0000_FFFF, "NumVFs");
      env.cfg_write(0, 12'h160, 8, 4'b0011);
      env.cfg_expect(0, 12'h160, 4, 32'h0000_FFFF, "NumVFs written while VF Enable is set");
      env.cfg_expect(0, 12'h158, 32'h0000_0009, 32'h0000_0009, "VF Enable and VF MSE");

      // VF headers and capabilities
      for (int f = 1; f <= 4; f += 3) begin
        env.cfg_expect(f, 12'h000, 32'hFFFF_FFFF, '1, "VF vendor and device ID");
        env.cfg_write(f, 12'h010, '1);
        env.cfg_expect(f, 12'h010, 0, '1, "VF BAR0");
        env.cfg_expect(f, 12'h040, 32'h0000_0010, 32'h0000_00FF, "VF PCIe capability");
        env.cfg_expect(f, 12'h044, 32'h1000_0000, 32'h1000_0000, "VF FLR capable");
        env.cfg_expect(f, 12'h080, 32'h0007_0011, 32'h07FF_00FF, "VF MSI-X, 8 vectors");
        env.cfg_expect(f, 12'h084, 32'h0000_1000, '1, "VF MSI-X table");
        env.cfg_expect(f, 12'h088, 32'h0000_1800, '1, "VF MSI-X PBA");
        env.cfg_expect(f, 12'h100, 32'h0000_000E, 32'h0000_FFFF, "VF ARI");
      end

      // Functions that do not exist and type 1 requests
      env.cfg_request(0, 5, 12'h000, 0, 4'hF, data, status);
      hep_check::equal(status, 3'b001, "CfgRd0 to VF 5 with NumVFs 4");
      env.cfg_request(0, 0, 12'h000, 0, 4'hF, data, status, 1);
      hep_check::equal(status, 3'b001, "CfgRd1");

      // Global registers through PF BAR0
      env.enable_function(0);
      expect_register(0, 20'h00000, 64'h4845_5001, 64'hFFFF_FFFF, "HEP_ID");
      expect_register(0, 20'h00008, {40'h0, 8'd128, 8'd64, 6'h0, 1'(env.model.page_1g_enable),
                                     1'(env.model.acl_enable)}, 64'h00FF_FF03, "HEP_BUILD");
      env.mmio_write(0, 20'h00010, 64'h0123_4567_89AB_CDEF);
      expect_register(0, 20'h00010, 64'h0123_4567_89AB_CDEF, '1, "SCRATCH");
      expect_register(2, 20'h00000, 2, 64'h7F, "VF_ID of VF 2");

      // One dword read of the upper half of SCRATCH
      env.mmio_read_raw(env.bar_address(0, 20'h00014), 4, value, status);
      hep_check::equal(status, 0, "1 DW read status");
      hep_check::equal(value[31:0], 32'h0123_4567, "1 DW read of SCRATCH bits 63:32");

      // A read to no BAR is UR and logged with its header
      env.cfg_write(0, 12'h104, '1);
      env.mmio_read_raw(64'h0000_0000_9000_0000, 4, value, status);
      hep_check::equal(status, 3'b001, "MRd to no BAR");
      env.cfg_expect(0, 12'h104, 32'h0010_0000, 32'h0010_0000, "AER unsupported request status");
      env.cfg_expect(0, 12'h11C, 32'h0000_0001, '1, "AER header log dword 0 of the UR request");
      env.cfg_expect(0, 12'h124, 32'h9000_0000, '1, "AER header log dword 2 of the UR request");
      // A UR of a non-posted request is an advisory non-fatal error. The
      // Advisory Non-Fatal Error Mask is set at reset, so no message yet.
      env.wait_cycles(50);
      hep_check::equal(env.monitor.messages.size(), 0, "error messages with the advisory mask set");

      // Correctable reporting on and the advisory mask clear: ERR_COR
      env.cfg_write(0, 12'h048, 32'h0000_0001, 4'b0001);
      env.cfg_write(0, 12'h114, 32'h0000_0000);
      env.mmio_read_raw(64'h0000_0000_9000_0000, 4, value, status);
      hep_check::equal(status, 3'b001, "second MRd to no BAR");
      env.wait_cycles(50);
      hep_check::ok(env.monitor.messages.size() > 0 &&
                    env.monitor.messages[0].requester_id == {env.bus, 8'h00} &&
                    env.monitor.messages[0].message_code == MSG_ERR_COR,
                    "ERR_COR with the PF requester ID after the UR");

      // A poisoned write to SCRATCH is dropped and logged
      env.cfg_write(0, 12'h104, '1);
      begin
        byte unsigned bytes[$];
        for (int i = 0; i < 8; i++) bytes.push_back(8'hA0 + i);
        env.mmio_write_raw(env.bar_address(0, 20'h00010), bytes, 1);
      end
      expect_register(0, 20'h00010, 64'h0123_4567_89AB_CDEF, '1, "SCRATCH after a poisoned write");
      env.cfg_expect(0, 12'h104, 32'h0000_1000, 32'h0000_1000, "AER poisoned TLP status");

      // A read longer than 2 DW is UR
      env.mmio_read_raw(env.bar_address(0, 20'h00000), 12, value, status);
      hep_check::equal(status, 3'b001, "3 DW MRd to BAR0");
    endtask

    // =========================================================================
    // rx_one_vf
    // =========================================================================

    task rx_one_vf();
      flow_key_t key = udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd2000);
      int lengths[$] = '{60, 64, 128, 1500, 61, 777, 2048, 3000, 9000, 256};
      int q = 5;
      bit [63:0] rx_head;

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);

      // Ring of 64 on pair 5 as local queue 2, buffers of 9,728 bytes at 16 KB
      rx_ring_up(1, q, 2, 8, 0, ring_iova, buffer_iova, 0);
      for (int i = 0; i < lengths.size(); i++) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 16384 + ((i % 3 == 1) ? 64'h800 : 64'h0);
        void'(env.tables[1].map_buffer(buffer, MAX_FRAME_BYTES));
        env.write_descriptor(1, ring_iova, i, buffer, MAX_FRAME_BYTES);
      end

      // Two more buffers in a 2 MB page and in a 1 GB page
      env.tables[1].map(64'h0080_0000, env.host.alloc(64'h20_0000, 64'h20_0000), PAGE_2M);
      env.tables[1].map(64'h4000_0000, env.host.alloc(64'h4000_0000, 64'h4000_0000), PAGE_1G);
      env.write_descriptor(1, ring_iova, lengths.size(), 64'h0080_0000 + 64'h1_2340,
                           MAX_FRAME_BYTES);
      env.write_descriptor(1, ring_iova, lengths.size() + 1, 64'h4000_0000 + 64'h123_4000,
                           MAX_FRAME_BYTES);
      lengths.push_back(1000);
      lengths.push_back(5000);
      for (int i = 0; i < lengths.size(); i++) begin
        walk_result_t result = hep_page_table::walk(env.host, env.tables[1].root, 3,
            env.model.rx_ring[q].base == 0 ? 0 : buffer_of(1, ring_iova, i), ACCESS_WRITE,
            env.model.page_1g_enable);
        if (result.status == XL_OK) coverage.sample_page(result.page_size);
      end
      env.ring_tail(q, 0, lengths.size());

      env.instance_map(0, 100, 1);
      env.default_action(1, ACT_DROP);
      env.flow_command(1, key, ACT_DELIVER, 2, FLOW_OP_INSERT, 16'h0101);

      // Misses then hits of the IOTLB, one frame at a time first
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 2000;
      for (int i = 0; i < lengths.size(); i++) begin
        hep_frame frame = hep_frame::udp4(lengths[i], 100, 32'h0A00_0001, 32'h0A00_0002,
                                          16'd1000, 16'd2000);
        void'(env.send_frame(0, frame));
      end
      env.wait_quiet(60000);
      env.check_all();
      env.mmio_read(0, 20'h20000 + 20'(64 * q) + 20'h10, rx_head);
      hep_check::equal(rx_head[11:0], lengths.size(), "RX_HEAD after the frames");

      // Delivery rate of 256-byte frames at line rate into one ring
      measure_delivery(q);
    endtask

    // Frames of 252 bytes on the MAC (256 with FCS) into pair q at line rate,
    // sixteen buffers to a 4 KB page so that at most one frame in 16 misses
    task measure_delivery(int q);
      int count = 200;
      int first = env.model.rx_ring[q].tail;
      int delivered = 0;
      longint unsigned first_sof;
      longint unsigned last_sof;
      real rate;

      for (int i = 0; i < count; i++) begin
        bit [63:0] buffer = buffer_iova + 64'h100_0000 + 64'(i) * 256;
        if (i % 16 == 0) void'(env.tables[1].map_buffer(buffer, 4096));
        env.write_descriptor(1, ring_iova, first + i, buffer, 256);
      end
      env.ring_tail(q, 0, first + count);
      env.wait_cycles(3000);

      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      first_sof = 0;
      for (int i = 0; i < count; i++) begin
        hep_frame frame = hep_frame::udp4(252, 100, 32'h0A00_0001, 32'h0A00_0002,
                                          16'd1000, 16'd2000);
        hep_outcome outcome = env.send_frame(0, frame);
        if (outcome.kind == OUT_DELIVER) delivered++;
      end
      env.wait_quiet(60000);
      first_sof = env.mac_rx[0].sent[env.mac_rx[0].sent.size() - count].sof_cycle;
      last_sof = env.mac_rx[0].sent[env.mac_rx[0].sent.size() - 1].sof_cycle;
      env.check_all();
      rate = real'(count - 1) * 450.0 / real'(last_sof - first_sof);
      $display("measure: RX delivery of %0d frames of 256 bytes offered at %0.1f Mpps into one ring, %0d expected delivered, %s (target 100 GbE line rate, 45.3 Mpps)",
               count, rate, delivered,
               (hep_check::errors == 0 && delivered == count) ? "all delivered" :
               "mismatches seen, target not met");
    endtask

    // =========================================================================
    // forward
    // =========================================================================

    task forward();
      flow_key_t key = udp_key(1, 32'hC0A8_0001, 32'hC0A8_0002, 16'd53, 16'd5353);
      flow_key_t key6 = '0;
      bit [63:0] value[5];
      bit [63:0] mask[5];

      bring_up(2);
      env.enable_function(1);
      env.enable_function(2);
      env.instance_map(0, 10, 1);
      env.instance_map(1, 20, 2);
      env.default_action(1, ACT_DROP);
      env.default_action(2, ACT_FORWARD);
      env.flow_command(0, key, ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h0001);
      key6.func = 1;
      key6.ip_v6 = 1;
      key6.protocol = 8'd6;
      key6.src_addr = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
      key6.dst_addr = 128'h2001_0DB8_0000_0000_0000_0000_0000_0002;
      key6.src_port = 16'd443;
      key6.dst_port = 16'd40000;
      env.flow_command(1, key6, ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h0002);

      // ACL rule forwarding TCP to port 22 of function 1
      foreach (value[i]) begin
        value[i] = 0;
        mask[i] = 0;
      end
      value[0] = {16'd22, 16'h0, 8'h0, 8'd6, 8'h0, 1'b0, 7'd1};
      mask[0]  = {16'hFFFF, 16'h0, 8'h0, 8'hFF, 8'h0, 1'b0, 7'h7F};
      env.acl_commit(3, value, mask, ACT_FORWARD);

      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 40; i++) begin
        int length = 60 + $urandom_range(1400);
        case (i % 4)
          0: void'(env.send_frame(0, hep_frame::udp4(length, 10, 32'hC0A8_0001, 32'hC0A8_0002,
                                                     16'd53, 16'd5353)));
          1: void'(env.send_frame(0, hep_frame::tcp6(length + 40, 10, key6.src_addr,
                                                     key6.dst_addr, 16'd443, 16'd40000)));
          2: void'(env.send_frame(0, tcp4_frame(length, 10, 16'd22)));
          default: void'(env.send_frame(1, hep_frame::udp4(length, 20, $urandom, $urandom,
                                                           16'($urandom), 16'($urandom))));
        endcase
      end
      env.wait_quiet(60000);
      env.check_all();
    endtask

    function hep_frame tcp4_frame(int length, bit [11:0] vlan, bit [15:0] destination_port);
      hep_frame frame = new();
      int l3;
      frame.ethernet();
      frame.vlan_tag(vlan);
      frame.ethertype(16'h0800);
      l3 = frame.ipv4(8'd6, 32'h0A01_0101, 32'h0A01_0102, 2);
      frame.tcp(16'd50000, destination_port);
      frame.finish(length, l3);
      return frame;
    endfunction

    // =========================================================================
    // drops
    // =========================================================================

    task drops();
      bit [63:0] value[5];
      bit [63:0] mask[5];
      flow_key_t drop_key = udp_key(1, 32'h0A00_0009, 32'h0A00_0002, 16'd7, 16'd7);
      flow_key_t deliver_key = udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd2000);
      flow_key_t vf2_key = udp_key(2, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd2000);
      bit [63:0] fault_iova[5];
      bit [63:0] slot;
      int q = 9;

      bring_up(4);
      env.fault_queue_setup();
      env.msix_setup(0, 0);
      vf_up(1);
      vf_up(2);
      env.instance_map(0, 10, 1);
      env.instance_map(0, 30, 3);
      env.instance_map(1, 20, 2);
      env.default_action(1, ACT_DROP);
      env.flow_command(1, drop_key, ACT_DROP, 0, FLOW_OP_INSERT, 16'h0010);
      env.flow_command(1, deliver_key, ACT_DELIVER, 1, FLOW_OP_INSERT, 16'h0011);
      env.flow_command(2, vf2_key, ACT_DELIVER, 0, FLOW_OP_INSERT, 16'h0012);

      // ACL rule dropping UDP to port 53 of function 1
      foreach (value[i]) begin
        value[i] = 0;
        mask[i] = 0;
      end
      value[0] = {16'd53, 16'h0, 8'h0, 8'd17, 8'h0, 1'b0, 7'd1};
      mask[0]  = {16'hFFFF, 16'h0, 8'h0, 8'hFF, 8'h0, 1'b0, 7'h7F};
      env.acl_commit(0, value, mask, ACT_DROP);

      // Ring of VF 1 local queue 1: good, not present, permission, out of range,
      // table read error, too small
      env.tables[1] = null;
      env.translation_setup(1, 2);
      rx_ring_up(1, q, 1, 4, 0, ring_iova, buffer_iova, 0);
      fault_iova[0] = buffer_iova;
      fault_iova[1] = buffer_iova + 64'h1_0000;
      fault_iova[2] = buffer_iova + 64'h2_0000;
      fault_iova[3] = 64'h0000_0000_4000_0000;
      fault_iova[4] = buffer_iova + 64'h40_0000;
      void'(env.tables[1].map_buffer(fault_iova[0], 2048));
      void'(env.tables[1].map_buffer(fault_iova[2], 2048, 1, 0));
      void'(env.tables[1].map_buffer(fault_iova[4], 2048));
      slot = env.tables[1].entry_address(fault_iova[4], 1, 0);
      env.host.inject(slot, 8, INJECT_POISON);
      for (int i = 0; i < 5; i++) env.write_descriptor(1, ring_iova, i, fault_iova[i], 2048);
      env.write_descriptor(1, ring_iova, 5, fault_iova[0] + 64'h800, 64);
      env.ring_tail(q, 0, 6);

      // VF 2 with translation disabled
      rx_ring_up(2, 10, 0, 4, 4, ring_iova, buffer_iova, 2048);
      env.wait_cycles(3000);
      env.mmio_write(0, 20'h10008 + 20'(16 * 2), 64'h003);

      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[1].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 1500;
      env.mac_rx[1].gap_cycles = 1500;

      // Classification drops
      void'(env.send_frame(0, malformed_frame(10)));
      void'(env.send_frame(0, hep_frame::udp4(100, 999, 1, 2, 3, 4)));
      void'(env.send_frame(0, hep_frame::udp4(100, 10, 32'h0A00_0009, 32'h0A00_0002, 7, 7)));
      void'(env.send_frame(0, hep_frame::udp4(100, 10, 32'h0A00_0005, 32'h0A00_0006, 999, 53)));
      begin
        hep_frame bad = hep_frame::udp4(100, 10, 32'h0A00_0001, 32'h0A00_0002, 1000, 2000);
        bad.error = 1;
        void'(env.send_frame(0, bad));
      end
      void'(env.send_frame(0, hep_frame::udp4(100, 30, 1, 2, 3, 4)));
      void'(env.send_frame(0, status_frame(10, PARSE_FRAGMENT)));
      void'(env.send_frame(0, status_frame(10, PARSE_NON_IP)));
      void'(env.send_frame(0, status_frame(10, PARSE_BEYOND_WINDOW)));

      // Delivery: good, four translation faults, buffer too small, ring empty
      for (int i = 0; i < 7; i++)
        void'(env.send_frame(0, hep_frame::udp4(200, 10, 32'h0A00_0001, 32'h0A00_0002, 1000,
                                                2000)));

      // No queue assigned to local queue 5, once the frames above are classified
      env.wait_mac_idle(2000);
      env.default_action(1, ACT_DELIVER, 5);
      void'(env.send_frame(0, hep_frame::udp4(100, 10, 32'h0A00_0007, 32'h0A00_0008, 1, 1)));

      // VF 2, translation disabled
      void'(env.send_frame(1, hep_frame::udp4(300, 20, 32'h0A00_0001, 32'h0A00_0002, 1000,
                                              2000)));

      env.wait_quiet(80000, 3000);
      env.check_all();
      for (int c = CNT_DROP_MALFORMED; c <= CNT_DROP_VF_DISABLED; c++) begin
        longint unsigned total = 0;
        if (c == CNT_DROP_OVERFLOW) continue;
        if (c == CNT_DROP_ACL && !env.model.acl_enable) continue;
        for (int f = 0; f < NUM_FUNC; f++) total += env.model.counters[f][c];
        hep_check::ok(total > 0, $sformatf("drop reason %s not reached", counter_e'(c)));
      end
    endtask

    function hep_frame malformed_frame(bit [11:0] vlan);
      hep_frame frame = hep_frame::udp4(100, vlan, 1, 2, 3, 4);
      frame.bytes[18] = 8'h43;
      return frame;
    endfunction

    function hep_frame status_frame(bit [11:0] vlan, parse_status_e status);
      hep_frame frame = new();
      int l3;
      frame.ethernet();
      frame.vlan_tag(vlan);
      case (status)
        PARSE_FRAGMENT: begin
          frame.ethertype(16'h0800);
          l3 = frame.ipv4(8'd17, 32'h0A00_0001, 32'h0A00_0002, 0, 1, 0);
          frame.udp(1000, 2000);
          frame.finish(200, l3);
        end
        PARSE_BEYOND_WINDOW: begin
          frame.ethertype(16'h86DD);
          l3 = frame.ipv6(8'd0, 128'h1, 128'h2);
          frame.ipv6_extension(8'd60);
          frame.ipv6_extension(8'd43);
          frame.ipv6_extension(8'd17);
          frame.udp(1000, 2000);
          frame.finish(300, l3, 1);
        end
        default: begin
          frame.ethertype(16'h0806);
          frame.finish(60);
        end
      endcase
      return frame;
    endfunction

    // =========================================================================
    // tx_one_vf
    // =========================================================================

    task tx_one_vf();
      int q = 7;
      int lengths[4] = '{60, 1000, 5000, 0};
      bit [63:0] base;
      bit [63:0] tx_head;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.mmio_write(0, 20'h98000 + 20'(8 * 1), 1);
      base = env.ring_memory(1, ring_iova, 4);
      env.queue_assign(q, 1, 0);
      env.ring_setup(q, 1, base, 4, 1, 1);
      for (int i = 0; i < 4; i++) begin
        bit [63:0] buffer = buffer_iova + 64'(i) * 16384 + 64'h100;
        bit [63:0] phys = env.tables[1].map_buffer(buffer, 8192, 1, 0);
        int pattern = 8'h11 * (i + 1);
        for (int b = 0; b < lengths[i]; b++) begin
          bit [63:0] address = buffer + b;
          walk_result_t result = hep_page_table::walk(env.host, env.tables[1].root, 3, address,
                                                      ACCESS_READ, 1);
          env.host.write8(result.phys, 8'(pattern + b));
        end
        env.write_descriptor(1, ring_iova, i, buffer, lengths[i]);
      end
      env.ring_tail(q, 1, 4);
      env.wait_quiet(40000);
      env.check_all();
      env.mmio_read(0, 20'h20000 + 20'(64 * q) + 20'h30, tx_head);
      hep_check::equal(tx_head[11:0], 4, "TX_HEAD after the descriptors");
    endtask

    // =========================================================================
    // desc_single
    // =========================================================================

    // Bound of the test, not of the specification: two host round trips, the
    // writeback timer and 1,000 cycles of pipeline
    localparam int SINGLE_BOUND = 2 * (450 + 40) + 256 + 1000;

    task desc_single();
      flow_key_t key = udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd2000);
      hep_outcome outcome;
      longint unsigned start;
      bit [63:0] base;

      bring_up(2);
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.flow_command(1, key, ACT_DELIVER, 0, FLOW_OP_INSERT, 16'h0001);

      // RX: one descriptor on an empty ring, then one frame
      rx_ring_up(1, 3, 0, 4, 1, ring_iova, buffer_iova, 2048);
      env.wait_cycles(2000);
      outcome = env.send_frame(0, hep_frame::udp4(128, 100, 32'h0A00_0001, 32'h0A00_0002,
                                                  16'd1000, 16'd2000));
      start = env.vif.cycle;
      while (!env.board.written_back(1, env.model.rx_ring[3], 0) &&
             env.vif.cycle < start + SINGLE_BOUND)
        env.wait_cycles(1);
      hep_check::ok(env.board.written_back(1, env.model.rx_ring[3], 0),
                    $sformatf("single RX descriptor not written back within %0d cycles",
                              SINGLE_BOUND));

      // TX: one descriptor on an empty ring
      base = env.ring_memory(1, ring_iova + 64'h1_0000, 4);
      env.queue_assign(4, 1, 1);
      env.ring_setup(4, 1, base, 4, 1, 1);
      begin
        bit [63:0] buffer = buffer_iova + 64'h10_0000;
        bit [63:0] phys = env.tables[1].map_buffer(buffer, 4096);
        for (int b = 0; b < 200; b++) env.host.write8(phys + b, 8'(b * 7));
        env.write_descriptor(1, base, 0, buffer, 200);
      end
      env.ring_tail(4, 1, 1);
      start = env.vif.cycle;
      while (env.mac_tx[0].received.size() == 0 && env.vif.cycle < start + SINGLE_BOUND)
        env.wait_cycles(1);
      hep_check::ok(env.mac_tx[0].received.size() > 0,
                    $sformatf("single TX descriptor not sent within %0d cycles", SINGLE_BOUND));
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // =========================================================================
    // reset_mid_traffic
    // =========================================================================

    task forward_setup();
      env.enable_function(1);
      env.instance_map(0, 10, 1);
      env.instance_map(1, 10, 1);
      env.default_action(1, ACT_FORWARD);
    endtask

    task reset_mid_traffic();
      hep_frame cut;
      hep_frame early;
      hep_frame burst[$];
      longint unsigned release_cycle;
      int received_before[NUM_PORTS];

      bring_up(2);
      forward_setup();
      for (int i = 0; i < 20; i++)
        void'(env.send_frame(i % 2, hep_frame::udp4(60 + $urandom_range(1000), 10, $urandom,
                                                    $urandom, 1, 2)));
      env.wait_quiet(30000);
      env.check_all();

      // A burst cut by reset: its frames may be lost, never altered
      for (int p = 0; p < NUM_PORTS; p++) received_before[p] = env.mac_tx[p].received.size();
      for (int i = 0; i < 30; i++) begin
        hep_frame frame = hep_frame::udp4(60 + $urandom_range(2000), 10, $urandom, $urandom, 1, 2);
        frame.port = i % 2;
        burst.push_back(frame);
        env.mac_rx[i % 2].send(frame);
      end
      env.wait_cycles(150);

      // Reset, with a 9,000-byte frame starting inside it on port 0 and a
      // minimum frame in the first normal cycle on port 1
      @(negedge env.vif.clk);
      env.vif.rst_n = 0;
      env.rc.on_reset();
      env.credits.on_reset();
      env.monitor.on_reset();
      env.responder.on_reset();
      env.model.reset_all();
      env.model.outcomes.delete();
      env.mac_rx[0].queue.delete();
      env.mac_rx[1].queue.delete();
      while (env.mac_rx[0].busy() || env.mac_rx[1].busy()) env.wait_cycles(1);
      cut = hep_frame::udp4(9000, 10, 1, 2, 3, 4);
      env.mac_rx[0].pace = MAC_PACE_BACK_TO_BACK;
      env.mac_rx[0].send(cut);
      env.wait_cycles(10);
      env.vif.rst_n = 1;
      env.vif.pcie_link_up = 1;
      release_cycle = env.vif.cycle;
      early = hep_frame::udp4(60, 10, 5, 6, 7, 8);
      early.not_before = release_cycle + 3;
      env.mac_rx[1].pace = MAC_PACE_BACK_TO_BACK;
      env.mac_rx[1].send(early);
      env.wait_cycles(4);
      hep_check::equal(early.sof_cycle, release_cycle + 3, "start of frame in the first normal cycle");
      hep_check::ok(cut.sof_cycle < release_cycle, "cut frame started inside the reset");

      // Frames that left before the reset are unaltered copies of the burst
      for (int p = 0; p < NUM_PORTS; p++)
        for (int r = received_before[p]; r < env.mac_tx[p].received.size(); r++) begin
          bit found = 0;
          foreach (burst[b]) if (burst[b].same_bytes(env.mac_tx[p].received[r].bytes)) found = 1;
          hep_check::ok(found, $sformatf("port %0d sent a frame not in the cut burst", p));
        end
      env.mac_tx[0].received.delete();
      env.mac_tx[1].received.delete();

      // After reset: the cut frame once as MAC error and the early frame as no
      // instance, both on the PF row
      env.model.count(0, CNT_DROP_MAC_ERROR);
      env.model.count(0, CNT_DROP_NO_INSTANCE);
      while (env.mac_rx[0].busy()) env.wait_cycles(1);
      env.enumerate(2);
      env.enable_function(0);
      env.wait_cycles(500);
      env.check_counters();

      // Traffic after the reset is forwarded normally
      forward_setup();
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 20; i++)
        void'(env.send_frame(i % 2, hep_frame::udp4(60 + $urandom_range(1000), 10, $urandom,
                                                    $urandom, 1, 2)));
      env.wait_quiet(30000);
      env.check_all();
    endtask

    // =========================================================================
    // backpressure
    // =========================================================================

    task backpressure();
      flow_key_t key = udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd2000);
      int q = 2;
      longint unsigned posted_before;
      longint unsigned writes_before;
      int warm = 8;
      int ring_size_log = 7;

      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.instance_map(1, 200, 1);
      env.default_action(1, ACT_FORWARD);
      env.flow_command(1, key, ACT_DELIVER, 0, FLOW_OP_INSERT, 16'h0001);
      rx_ring_up(1, q, 0, ring_size_log, 0, ring_iova, buffer_iova, 0);

      // Descriptors 8 to 15 share the pages of 0 to 7, so they need no walk
      for (int i = 0; i < 100; i++) begin
        bit [63:0] buffer = (i < 16) ? buffer_iova + 64'(i % 8) * 4096 + 64'(i / 8) * 2048
                                     : buffer_iova + 64'h10_0000 + 64'(i) * 4096;
        if (i < 8 || i >= 16) void'(env.tables[1].map_buffer(buffer, 2048));
        env.write_descriptor(1, ring_iova, i, buffer, 2048);
      end
      env.ring_tail(q, 0, 100);

      env.monitor.ready_percent = 60;
      env.mac_tx[0].ready_percent = 30;
      env.mac_tx[1].ready_percent = 30;
      env.credits.capacity[CREDIT_PH] = 8;
      env.credits.capacity[CREDIT_PD] = 32;
      env.credits.capacity[CREDIT_NPH] = 4;
      env.credits.infinite[CREDIT_CPLH] = 0;
      env.credits.infinite[CREDIT_CPLD] = 0;

      // Warm the IOTLB and the descriptor prefetch
      for (int i = 0; i < warm; i++)
        void'(env.send_frame(0, hep_frame::udp4(256, 100, 32'h0A00_0001, 32'h0A00_0002, 1000,
                                                2000)));
      env.wait_quiet(40000);

      // Non-posted starved: posted writes of delivered frames must still flow
      env.credits.starve(CREDIT_NPH, 1);
      env.credits.starve(CREDIT_NPD, 1);
      posted_before = env.monitor.counts[TLP_CLASS_POSTED];
      writes_before = env.host.writes.size();
      for (int i = 0; i < 8; i++)
        void'(env.send_frame(0, hep_frame::udp4(256, 100, 32'h0A00_0001, 32'h0A00_0002, 1000,
                                                2000)));
      env.wait_cycles(3000);
      hep_check::ok(env.monitor.counts[TLP_CLASS_POSTED] > posted_before,
                    "no posted TLP during non-posted starvation with 8 frames to deliver");
      $display("measure: %0d posted TLPs in 3,000 cycles of non-posted starvation",
               env.monitor.counts[TLP_CLASS_POSTED] - posted_before);
      env.credits.starve(CREDIT_NPH, 0);
      env.credits.starve(CREDIT_NPD, 0);

      // Posted starved with traffic in both directions, then completions starved
      env.credits.starve(CREDIT_PH, 1);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 60; i++) begin
        if (i % 2 == 0)
          void'(env.send_frame(0, hep_frame::udp4(60 + $urandom_range(1400), 100, 32'h0A00_0001,
                                                  32'h0A00_0002, 1000, 2000)));
        else
          void'(env.send_frame(1, hep_frame::udp4(60 + $urandom_range(1400), 200, $urandom,
                                                  $urandom, 5, 6)));
      end
      env.wait_cycles(2000);
      env.credits.starve(CREDIT_PH, 0);
      env.credits.starve(CREDIT_CPLH, 1);
      fork
        begin
          bit [63:0] value;
          env.mmio_read(0, 20'h00000, value);
          hep_check::equal(value[31:0], 32'h4845_5001, "HEP_ID read across completion starvation");
        end
        begin
          env.wait_cycles(1500);
          env.credits.starve(CREDIT_CPLH, 0);
        end
      join
      env.wait_quiet(120000, 3000);
      env.check_all();
      $display("measure: credit stall cycles PH %0d NPH %0d CPLH %0d, MAC TX stalls %0d/%0d, RC NP stalls %0d",
               env.credits.stall_cycles[CREDIT_PH], env.credits.stall_cycles[CREDIT_NPH],
               env.credits.stall_cycles[CREDIT_CPLH], env.mac_tx[0].stall_cycles,
               env.mac_tx[1].stall_cycles, env.rc.np_stalls);
    endtask

    // =========================================================================
    // burst_min_frames
    // =========================================================================

    task burst_min_frames();
      int frames = 1000;
      bit [63:0] value[5];
      bit [63:0] mask[5];
      longint unsigned first_sof;
      longint unsigned last_sof;
      longint unsigned total = 0;
      int inserts = 0;
      real rate;

      void'($value$plusargs("FRAMES=%d", frames));
      bring_up(2);
      env.enable_function(1);
      env.enable_function(2);
      env.instance_map(0, 10, 1);
      env.instance_map(1, 20, 2);
      env.default_action(1, ACT_DROP);
      env.default_action(2, ACT_DROP);
      env.flow_command(0, udp_key(1, 32'h0A00_0001, 32'h0A00_0002, 1, 1), ACT_FORWARD, 0,
                       FLOW_OP_INSERT, 16'h0001);
      env.flow_command(0, udp_key(2, 32'h0A00_0001, 32'h0A00_0002, 1, 1), ACT_FORWARD, 0,
                       FLOW_OP_INSERT, 16'h0002);
      foreach (value[i]) begin
        value[i] = 0;
        mask[i] = 0;
      end
      value[0] = {16'd53, 48'h0};
      mask[0]  = {16'hFFFF, 48'h0};
      env.acl_commit(0, value, mask, ACT_DROP);

      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < frames; i++)
        for (int p = 0; p < NUM_PORTS; p++) begin
          bit [11:0] vlan = (p == 0) ? 10 : 20;
          case (i % 3)
            0: void'(env.send_frame(p, hep_frame::udp4(60, vlan, 32'h0A00_0001, 32'h0A00_0002, 1, 1)));
            1: void'(env.send_frame(p, hep_frame::udp4(60, vlan, $urandom, $urandom, 9, 53)));
            default: void'(env.send_frame(p, hep_frame::udp4(60, vlan, $urandom, $urandom, 9, 9)));
          endcase
        end

      // One flow insert every 256 cycles through the PF window during the burst
      background_stop = 0;
      fork
        while (!background_stop) begin
          longint unsigned tick = env.vif.cycle;
          env.flow_command(0, udp_key(2, 32'hC000_0000 + inserts, 32'h0B00_0000, 7, 7),
                           ACT_DROP, 0, FLOW_OP_INSERT, 16'(16'h1000 + inserts));
          inserts++;
          while (env.vif.cycle < tick + 256) env.wait_cycles(1);
        end
      join_none
      while (env.mac_rx[0].busy() || env.mac_rx[1].busy()) env.wait_cycles(16);
      background_stop = 1;
      env.wait_quiet(60000, 2000);

      first_sof = env.mac_rx[0].sent[0].sof_cycle;
      last_sof = 0;
      for (int p = 0; p < NUM_PORTS; p++)
        foreach (env.mac_rx[p].sent[i]) begin
          if (env.mac_rx[p].sent[i].sof_cycle < first_sof) first_sof = env.mac_rx[p].sent[i].sof_cycle;
          if (env.mac_rx[p].sent[i].sof_cycle > last_sof) last_sof = env.mac_rx[p].sent[i].sof_cycle;
        end
      env.check_all(1);
      for (int f = 0; f < NUM_FUNC; f++)
        for (int c = 0; c < NUM_COUNTERS; c++)
          if (c != CNT_TX_SENT && c != CNT_TX_ERROR) total += env.model.counters[f][c];
      hep_check::equal(total, 2 * frames, "one outcome per frame in the model");
      rate = real'(2 * frames - 1) * 450.0 / real'(last_sof - first_sof + 1);
      $display("measure: %0d minimum frames offered at %0.1f Mpps on two ports with %0d flow inserts, %s (target 297.6 Mpps without loss)",
               2 * frames, rate, inserts,
               (hep_check::errors == 0) ? "every frame counted once" : "mismatches seen, target not met");
    endtask

`include "hep_top_tests_more.sv"
`include "hep_top_tests_load.sv"
`include "hep_top_tests_rate.sv"
`include "hep_top_tests_txrate.sv"
`include "hep_top_random.sv"
`include "hep_top_tests_reset.sv"
`include "hep_top_tests_flr.sv"
`include "hep_top_tests_probe.sv"
`include "hep_top_tests_errors.sv"
`include "hep_top_tests_edges.sv"
`include "hep_top_tests_egress.sv"
`include "hep_top_tests_bus_master.sv"
`include "hep_top_tests_withdrawn.sv"
`include "hep_top_tests_flr_walk.sv"
`include "hep_top_tests_cfg_edges.sv"

  endclass

endpackage
