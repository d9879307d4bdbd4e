// =============================================================================
// hep_top_tests_cfg_edges.sv : flow, instance map and TX hold edge cycles
// =============================================================================

    // Test bounds, not design limits
    localparam int EDGE_ATTEMPTS      = 12;
    localparam int EDGE_END_WAIT      = 20000;
    localparam int EDGE_FRAME_BYTES   = 200;
    localparam int EDGE_VLAN_PF       = 20;
    localparam int EDGE_VLAN_1        = 21;
    localparam int EDGE_VLAN_2        = 22;
    localparam int EDGE_MAP_VLAN      = 30;
    localparam int EDGE_MAP_SPACING   = 60;
    localparam int ORDER_FRAMES       = 120;
    localparam int ORDER_LENGTH       = 1500;
    localparam int ORDER_OTHER_LENGTH = 1024;
    localparam int ORDER_HOLD         = 15000;
    localparam int ORDER_TOGGLES      = 6;
    localparam int ORDER_WINDOW       = 2000;
    localparam int ORDER_OTHER_WINDOW = 96;
    localparam int ORDER_WARM_WAIT    = 60000;
    localparam int EDGE_FAR           = 32'h7FFF_FFFF;

    // Half the line rate of the other ring in one window: 2,000 cycles carry
    // 53 frames of 1,024 bytes at 100 Gb/s
    localparam int ORDER_OTHER_FLOOR  = 26;

    // Specified values
    localparam int MAP_NEW_FROM       = 4;
    localparam int MAP_OLD_UNTIL      = -8;
    localparam int FLOW_FIFO_SLOTS    = 16;

    // Register offsets inside a flow command window
    localparam bit [19:0] WINDOW_ACTION = 20'h28;
    localparam bit [19:0] WINDOW_GO     = 20'h30;
    localparam bit [19:0] WINDOW_STATUS = 20'h38;
    localparam bit [19:0] WINDOW_RESULT = 20'h40;

    // Cycle of the hot reset pulse, set inside a forked branch
    longint unsigned edge_pulse;

    task run_cfg_edges(string name, output bit known);
      known = 1;
      case (name)
        "flow_flr_edges":      flow_flr_edges();
        "flow_reset_commands": flow_reset_commands();
        "imap_write_edges":    imap_write_edges();
        "tx_holdoff_order":    tx_holdoff_order();
        default:               known = 0;
      endcase
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    function bit [19:0] window_base(int f);
      return (f == 0) ? 20'h40000 : 20'h00200;
    endfunction

    function bit [63:0] go_value(flow_op_e op, bit [15:0] cookie);
      return (64'(cookie) << 16) | 64'(op);
    endfunction

    function hep_tlp edge_write(int f, bit [19:0] offset, bit [63:0] value);
      byte unsigned bytes[$];
      for (int i = 0; i < 8; i++) bytes.push_back(value[8*i +: 8]);
      return hep_tlp::mem_write(env.bar_address(f, offset), bytes, env.rc.requester_id);
    endfunction

    function hep_tlp edge_read(int f, bit [19:0] offset);
      int tag = env.rc.allocate_tag();
      return hep_tlp::mem_read(env.bar_address(f, offset), 8, env.rc.requester_id, 8'(tag));
    endfunction

    function hep_tlp edge_flr(int f);
      int tag = env.rc.allocate_tag();
      return hep_tlp::config_request(1, 0, {env.bus, 8'(f)}, 12'h048, 32'h0000_8000, 4'b0010,
                                     env.rc.requester_id, 8'(tag));
    endfunction

    // VF Enable and VF MSE cleared in the PF's SR-IOV control
    function hep_tlp edge_vf_enable_clear();
      int tag = env.rc.allocate_tag();
      return hep_tlp::config_request(1, 0, {env.bus, 8'h00}, 12'h158, 32'h0, 4'b0001,
                                     env.rc.requester_id, 8'(tag));
    endfunction

    task edge_read_answer(hep_tlp request, output bit [2:0] status, output bit [63:0] data);
      hep_tlp completion;
      env.rc.wait_completion(request.tag, env.completion_timeout, completion);
      status = 3'b111;
      data = 0;
      if (!hep_check::ok(completion != null, $sformatf("no completion for %s", request.describe())))
        return;
      status = completion.status;
      for (int i = 0; i < 8 && i < completion.data.size(); i++) data[8*i +: 8] = completion.data[i];
    endtask

    function flow_key_t edge_key(int f, int n);
      return udp_key(f, 32'h0A10_0000 + 32'(n), 32'h0A20_0000 + 32'(f), 16'(1000 + n), 16'd2000);
    endfunction

    // IPv4 frame of a key, with UDP ports for protocol 17
    function hep_frame key_frame(flow_key_t key, int vlan);
      hep_frame frame = new();
      int l3;
      frame.ethernet();
      frame.vlan_tag(12'(vlan));
      frame.ethertype(16'h0800);
      l3 = frame.ipv4(key.protocol, key.src_addr[31:0], key.dst_addr[31:0]);
      if (key.protocol == 8'd17) frame.udp(key.src_port, key.dst_port);
      frame.finish(EDGE_FRAME_BYTES, l3);
      return frame;
    endfunction

    // Staging registers of a window, written through the model
    task stage(int f, flow_key_t key, action_kind_e kind);
      bit [63:0] words[5];
      hep_ref_model::words_of_key(key, words);
      for (int i = 0; i < 5; i++) env.mmio_write(f, window_base(f) + 20'(8 * i), words[i]);
      env.mmio_write(f, window_base(f) + WINDOW_ACTION, 64'(kind));
      env.flush_writes();
    endtask

    task staging_read(int f, output bit [63:0] words[6]);
      for (int i = 0; i < 6; i++) env.mmio_read(f, window_base(f) + 20'(8 * i), words[i]);
    endtask

    // Pops a window's results, cookie in bits 31:16 and result in bits 2:0
    task window_results(int f, output bit [31:0] results[$]);
      bit [63:0] value;
      results.delete();
      for (int i = 0; i <= FLOW_RESULT_DEPTH; i++) begin
        env.mmio_read(f, window_base(f) + WINDOW_RESULT, value);
        if (!value[63]) break;
        results.push_back({value[31:16], 13'h0, value[2:0]});
      end
    endtask

    // Frames of keys on one VLAN of port 0, through the model
    task key_frames(const ref flow_key_t keys[$], input int vlan);
      foreach (keys[i]) void'(env.send_frame(0, key_frame(keys[i], vlan)));
    endtask

    // =========================================================================
    // flow_flr_edges
    // =========================================================================

    // Flow commands of VF 1 just before its FLR takes effect, in it, and in
    // the first cycle after its end, with commands of VF 2 in the same cycles
    task flow_flr_edges();
      flow_key_t keys[$];

      bring_up(2);
      env.enable_function(1);
      env.enable_function(2);
      env.instance_map(0, EDGE_VLAN_1, 1);
      env.instance_map(0, EDGE_VLAN_2, 2);
      env.default_action(1, ACT_DROP);
      env.default_action(2, ACT_DROP);
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 16;

      env.flow_command(1, edge_key(1, 0), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h1100);
      env.flow_command(2, edge_key(2, 0), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h2100);
      keys.push_back(edge_key(1, 0));
      key_frames(keys, EDGE_VLAN_1);
      keys.delete();
      keys.push_back(edge_key(2, 0));
      key_frames(keys, EDGE_VLAN_2);
      env.wait_quiet(20000);
      env.check_all();

      flow_start_edge();
      flow_end_edge();
    endtask

    // Commands of both VFs from W - 2 to W + 7 around the FLR write of VF 1 in
    // cycle W. Those of VF 1 up to W + 3 are served and then cleared by the
    // reset, later ones are dropped. VF 2 keeps every command and entry.
    task flow_start_edge();
      hep_tlp train[$];
      hep_tlp flr;
      flow_key_t keys[$];
      flow_key_t moved;
      bit [63:0] words[5];
      bit on_time;
      bit [2:0] status;
      bit [31:0] data;
      longint unsigned ready_cycle;
      bit ready;
      string offsets = "";
      bit [19:0] go = window_base(1) + WINDOW_GO;

      // The third command of VF 2 changes only the low source address
      moved = edge_key(2, 1);
      moved.src_addr = edge_key(2, 2).src_addr;
      stage(1, edge_key(1, 1), ACT_FORWARD);
      stage(2, edge_key(2, 1), ACT_FORWARD);
      hep_ref_model::words_of_key(moved, words);

      flr = edge_flr(1);
      train.push_back(edge_write(2, go, go_value(FLOW_OP_INSERT, 16'h2101)));
      train.push_back(edge_write(1, go, go_value(FLOW_OP_INSERT, 16'h1101)));
      train.push_back(flr);
      train.push_back(edge_write(1, go, go_value(FLOW_OP_INSERT, 16'h1102)));
      train.push_back(edge_write(2, go, go_value(FLOW_OP_INSERT, 16'h2102)));
      train.push_back(edge_write(1, go, go_value(FLOW_OP_INSERT, 16'h1103)));
      train.push_back(edge_write(1, go, go_value(FLOW_OP_INSERT, 16'h1104)));
      train.push_back(edge_write(2, window_base(2) + 20'h10, words[2]));
      train.push_back(edge_write(2, go, go_value(FLOW_OP_INSERT, 16'h2103)));
      train.push_back(edge_write(1, go, go_value(FLOW_OP_DELETE, 16'h1105)));
      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      end_send_train(train, env.vif.cycle + 8, on_time);
      if (!hep_check::ok(on_time, "flow_flr_edges: start train not placed in consecutive cycles"))
        return;

      // Model: VF 2 in order, VF 1 up to W + 3 and then its reset
      env.model.register_write(2, go, go_value(FLOW_OP_INSERT, 16'h2101));
      env.model.register_write(1, go, go_value(FLOW_OP_INSERT, 16'h1101));
      env.model.register_write(1, go, go_value(FLOW_OP_INSERT, 16'h1102));
      env.model.register_write(2, go, go_value(FLOW_OP_INSERT, 16'h2102));
      env.model.register_write(1, go, go_value(FLOW_OP_INSERT, 16'h1103));
      env.model.register_write(2, window_base(2) + 20'h10, words[2]);
      env.model.register_write(2, go, go_value(FLOW_OP_INSERT, 16'h2103));
      env.model.config_write(1, 12'h048, 32'h0000_8000, 4'b0010, env.bus, flr.arrival);
      end_status(flr, status, data);
      hep_check::equal(status, STATUS_SC, "status of the FLR write of VF 1");
      foreach (train[i])
        offsets = {offsets, $sformatf(" %0d", longint'(train[i].arrival) - longint'(flr.arrival))};
      $display("flow_flr_edges: start train at offsets%s from the FLR write", offsets);

      env.wait_vf_ready(1, EDGE_END_WAIT, ready_cycle, ready);
      if (!hep_check::ok(ready, "VF 1 still in reset after the start train")) return;
      env.enable_function(1);
      env.wait_cycles(200);

      env.flow_results_expect(1, "VF 1 window after commands around its FLR");
      env.flow_results_expect(2, "VF 2 window across the FLR of VF 1");
      expect_register(1, window_base(1) + WINDOW_STATUS, FLOW_FIFO_SLOTS, 64'h1F,
                      "free command slots after the FLR of VF 1");

      // No entry of VF 1 from before its reset hits, every entry of VF 2 does
      keys.push_back(edge_key(1, 0));
      keys.push_back(edge_key(1, 1));
      key_frames(keys, EDGE_VLAN_1);
      keys.delete();
      keys.push_back(edge_key(2, 0));
      keys.push_back(edge_key(2, 1));
      keys.push_back(moved);
      key_frames(keys, EDGE_VLAN_2);
      env.wait_quiet(20000);
      env.check_all();

      // A key of VF 1 from before the reset is new to the table again
      env.flow_command(1, edge_key(1, 1), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h1106);
      keys.delete();
      keys.push_back(edge_key(1, 1));
      key_frames(keys, EDGE_VLAN_1);
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // Delete and insert commands of VF 1 in consecutive cycles around the end
    // of its FLR, configuration reads on both sides. The delete names a key
    // that VF 1 inserted before the reset, so when served it finds nothing.
    task flow_end_edge();
      int guess;
      bit delete_at_end = 0;
      bit insert_at_end = 0;

      flow_end_measure(guess);
      if (guess < 0) return;
      guess = (guess > 8) ? guess - 2 : 6;
      for (int attempt = 0; attempt < EDGE_ATTEMPTS && !(delete_at_end && insert_at_end) &&
                            hep_check::errors == 0; attempt++) begin
        int end_offset;
        bit exact;
        bit delete_first;
        bit insert_first;
        flow_end_attempt(attempt, guess, end_offset, exact, delete_first, insert_first);
        if (delete_first) delete_at_end = 1;
        if (insert_first) insert_at_end = 1;
        if (end_offset == EDGE_FAR) guess += 6;
        else if (end_offset == -EDGE_FAR) guess -= 6;
        else guess = insert_at_end ? end_offset : end_offset - 1;
      end
      hep_check::ok(insert_at_end, "insert of VF 1 never placed in the first cycle after its FLR");
      hep_check::ok(delete_at_end, "delete of VF 1 never placed in the first cycle after its FLR");
    endtask

    // First configuration read answered with SC after an FLR of VF 1, as an
    // offset from the FLR write, or -1
    task flow_end_measure(output int first_sc);
      hep_tlp started[$];
      longint unsigned deadline;
      first_sc = -1;
      end_start_reset(END_VF_FLR, started);
      env.model.config_write(1, 12'h048, 32'h0000_8000, 4'b0010, env.bus, started[0].arrival);
      deadline = env.vif.cycle + EDGE_END_WAIT;
      while (first_sc < 0 && env.vif.cycle < deadline) begin
        hep_tlp request = end_cfg_read(1, 12'h000);
        bit [2:0] status;
        bit [31:0] data;
        env.rc.send(request);
        end_status(request, status, data);
        if (request.arrival < started[0].arrival + 4) continue;
        if (status == STATUS_SC) first_sc = int'(request.arrival - started[0].arrival);
        else hep_check::equal(status, STATUS_CRS, "configuration read of VF 1 during its FLR");
      end
      end_check_started(started);
      hep_check::ok(first_sc > 0, "FLR of VF 1 never ended");
      $display("flow_flr_edges: first SC configuration read %0d cycles after the FLR write", first_sc);
      env.enable_function(1);
      env.wait_cycles(2000);
    endtask

    // One FLR with the train placed so that the delete arrives guess cycles
    // after the FLR write. Returns the offset of the first request served out
    // of reset, +/-7FFFFFFFh when the train lies wholly in or after the
    // reset, and whether the delete or the insert arrived exactly then.
    task flow_end_attempt(int attempt, int guess, output int end_offset, output bit exact,
                          output bit delete_first, output bit insert_first);
      hep_tlp started[$];
      hep_tlp train[$];
      bit [31:0] results[$];
      bit [63:0] words[6];
      bit [31:0] device;
      bit [15:0] cookie_delete = 16'(16'h1400 + attempt);
      bit [15:0] cookie_insert = 16'(16'h1500 + attempt);
      bit [19:0] go = window_base(1) + WINDOW_GO;
      bit delete_served = 0;
      bit insert_served = 0;
      int delete_offset;
      int insert_offset;
      int crs_max = -EDGE_FAR;
      int sc_min = EDGE_FAR;
      int reset_max;
      bit on_time;
      bit ready;
      longint unsigned ready_cycle;
      string statuses = "";
      flow_key_t keys[$];

      end_offset = EDGE_FAR;
      exact = 0;
      delete_first = 0;
      insert_first = 0;

      // An entry that the reset retires, staged again for the commands
      env.flow_command(1, edge_key(1, 3), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'(16'h1300 + attempt));

      end_start_reset(END_VF_FLR, started);
      for (int i = 0; i < TRAIN_BEFORE; i++) train.push_back(end_cfg_read(1, 12'h000));
      train.push_back(edge_write(1, go, go_value(FLOW_OP_DELETE, cookie_delete)));
      train.push_back(edge_write(1, go, go_value(FLOW_OP_INSERT, cookie_insert)));
      for (int i = 0; i < TRAIN_AFTER; i++) train.push_back(end_cfg_read(1, 12'h000));
      end_send_train(train, end_start + longint'(guess - TRAIN_BEFORE), on_time);
      env.model.config_write(1, 12'h048, 32'h0000_8000, 4'b0010, env.bus, started[0].arrival);
      end_check_started(started);
      if (!hep_check::ok(train[0].cycle != 0, "end train of VF 1 planned before its FLR write was sent"))
        return;

      // Configuration reads bound the end from both sides
      foreach (train[i]) begin
        int offset = int'(longint'(train[i].arrival) - longint'(started[0].arrival));
        if (i == TRAIN_BEFORE) delete_offset = offset;
        if (i == TRAIN_BEFORE + 1) insert_offset = offset;
        if (train[i].is_config()) begin
          bit [2:0] status;
          bit [31:0] data;
          end_status(train[i], status, data);
          statuses = {statuses, $sformatf(" %0d:%0d", offset, status)};
          if (status == STATUS_CRS && offset > crs_max) crs_max = offset;
          else if (status == STATUS_SC && offset < sc_min) sc_min = offset;
          else if (status != STATUS_CRS && status != STATUS_SC)
            hep_check::fail($sformatf("configuration read of VF 1 status %0d around its reset end",
                                      status));
        end
      end
      env.wait_vf_ready(1, EDGE_END_WAIT, ready_cycle, ready);
      if (!hep_check::ok(ready, "VF 1 still in reset after the end train")) return;
      env.wait_cycles(200);

      // Results, UR Detected and the staging that the served commands used
      window_results(1, results);
      env.cfg_read(1, 12'h048, device);
      staging_read(1, words);
      foreach (results[i]) begin
        if (results[i][31:16] == cookie_delete) delete_served = 1;
        else if (results[i][31:16] == cookie_insert) insert_served = 1;
        else hep_check::fail($sformatf("VF 1 result of cookie %0h after its reset", results[i][31:16]));
      end
      $display("flow_flr_edges: attempt %0d, %s, delete at %0d %s, insert at %0d %s, UR %0d, reads%s",
               attempt, on_time ? "placed" : "not placed", delete_offset,
               delete_served ? "served" : "dropped", insert_offset,
               insert_served ? "served" : "dropped", device[19], statuses);

      hep_check::ok(crs_max < sc_min, "configuration read of VF 1 with CRS after one with SC");
      if (delete_offset <= crs_max) hep_check::ok(!delete_served, "delete served before a CRS read");
      if (insert_offset <= crs_max) hep_check::ok(!insert_served, "insert served before a CRS read");
      if (delete_offset >= sc_min) hep_check::ok(delete_served, "delete dropped after an SC read");
      if (insert_offset >= sc_min) hep_check::ok(insert_served, "insert dropped after an SC read");
      hep_check::ok(!delete_served || insert_served, "delete served and the insert after it dropped");

      // Expected results from the model, with the staging read back
      for (int i = 0; i < 6; i++) env.model.flow_stage[1][i] = words[i];
      if (delete_served) env.model.flow_window_write(1, 8'h30, go_value(FLOW_OP_DELETE, cookie_delete));
      if (insert_served) env.model.flow_window_write(1, 8'h30, go_value(FLOW_OP_INSERT, cookie_insert));
      foreach (results[i]) begin
        bit [31:0] expected;
        if (!hep_check::ok(env.model.flow_results[1].size() > 0, "VF 1 result not expected")) break;
        expected = env.model.flow_results[1].pop_front();
        hep_check::equal(results[i][31:16], expected[31:16], "VF 1 result cookie after its reset");
        hep_check::equal(results[i][2:0], expected[2:0], "VF 1 result code after its reset");
      end
      env.model.flow_results[1].delete();

      // End of the reset from the requests on both sides of it
      reset_max = crs_max;
      end_offset = sc_min;
      if (delete_served && delete_offset < end_offset) end_offset = delete_offset;
      if (insert_served && insert_offset < end_offset) end_offset = insert_offset;
      if (!delete_served && delete_offset > reset_max) reset_max = delete_offset;
      if (!insert_served && insert_offset > reset_max) reset_max = insert_offset;
      if (end_offset != EDGE_FAR && reset_max == -EDGE_FAR) end_offset = -EDGE_FAR;
      exact = on_time && end_offset != EDGE_FAR && end_offset != -EDGE_FAR && end_offset == reset_max + 1;
      delete_first = exact && delete_served && end_offset == delete_offset;
      insert_first = exact && insert_served && end_offset == insert_offset;
      if (delete_first) $display("flow_flr_edges: delete in the first cycle after the end, %0d cycles after the FLR write", end_offset);
      if (insert_first) $display("flow_flr_edges: insert in the first cycle after the end, %0d cycles after the FLR write", end_offset);

      // A command without a result must have been refused as a write to a
      // function in reset. The flag is judged only when the train finds the
      // last cycle in reset, because step 4 clears it along with the VF's
      // other configuration registers.
      if (delete_served && insert_served)
        hep_check::equal(device[19], 0, "VF 1 Unsupported Request Detected with every command served");
      else if (exact)
        hep_check::equal(device[19], 1, "VF 1 Unsupported Request Detected with a command dropped at the reset end");

      // Frames of the key from before the reset and of the staged key
      env.enable_function(1);
      keys.push_back(edge_key(1, 3));
      begin
        flow_key_t staged = hep_ref_model::key_of_words(words, 1);
        if (staged != edge_key(1, 3)) keys.push_back(staged);
      end
      key_frames(keys, EDGE_VLAN_1);
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // =========================================================================
    // flow_reset_commands
    // =========================================================================

    // Commands of the PF and of two VFs queued when a PF FLR (+RESET_KIND=0),
    // a hot reset (+RESET_KIND=1) or a VF Enable clear (+RESET_KIND=2) starts,
    // and sent up to a few cycles after its start
    task flow_reset_commands();
      int reset_kind = 0;
      bit vfs_only;
      int before_count;
      hep_tlp train[$];
      int train_window[$];
      bit [15:0] train_cookie[$];
      hep_tlp status_read;
      hep_tlp start;
      bit on_time;
      bit [2:0] status;
      bit [63:0] data;
      longint unsigned reference;
      string offsets = "";
      string kind_name;

      void'($value$plusargs("RESET_KIND=%d", reset_kind));
      vfs_only = reset_kind == 2;
      kind_name = (reset_kind == 0) ? "PF FLR" : (reset_kind == 1) ? "hot reset" : "VF Enable clear";
      bring_up(2);
      env.enable_function(1);
      env.enable_function(2);
      flow_reset_map();
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.mac_rx[0].gap_cycles = 16;

      env.flow_command(0, edge_key(2, 10), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h3000);
      env.flow_command(1, edge_key(1, 10), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h3100);
      env.flow_command(2, edge_key(2, 11), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h3200);
      env.flow_command(0, edge_key(0, 10), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h3001);
      flow_reset_frames();
      env.wait_quiet(20000);
      env.check_all();

      // Commands of the three windows in turn, the PF's status, the reset and
      // eight more. A VF Enable clear leaves the PF's commands to run, so its
      // train stays short enough that the command FIFO never fills.
      before_count = vfs_only ? 9 : 18;
      stage(0, vfs_only ? edge_key(0, 12) : edge_key(2, 12), ACT_FORWARD);
      stage(1, edge_key(1, 12), ACT_FORWARD);
      stage(2, edge_key(2, 13), ACT_FORWARD);
      for (int i = 0; i < before_count; i++) begin
        train_cookie.push_back(16'(16'h3300 + i));
        train.push_back(edge_write(i % 3, window_base(i % 3) + WINDOW_GO,
                                   go_value(FLOW_OP_INSERT, train_cookie[$])));
        train_window.push_back(i % 3);
      end
      status_read = edge_read(0, window_base(0) + WINDOW_STATUS);
      train.push_back(status_read);
      train_window.push_back(-1);
      train_cookie.push_back(0);
      if (reset_kind == 0) start = edge_flr(0);
      else if (vfs_only) start = edge_vf_enable_clear();
      if (start != null) begin
        train.push_back(start);
        train_window.push_back(-1);
        train_cookie.push_back(0);
      end
      for (int i = 0; i < 8; i++) begin
        train_cookie.push_back(16'(16'h3400 + i));
        train.push_back(edge_write(i % 3, window_base(i % 3) + WINDOW_GO,
                                   go_value(FLOW_OP_INSERT, train_cookie[$])));
        train_window.push_back(i % 3);
      end
      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      if (start != null) begin
        end_send_train(train, env.vif.cycle + 8, on_time);
        reference = start.arrival;
      end else begin
        // Pulse sampled so that the status read arrives in H - 6
        longint unsigned first = env.vif.cycle + 8;
        edge_pulse = 0;
        fork
          begin
            while (env.vif.cycle < first + 18 + 6) @(negedge env.vif.clk);
            env.vif.pcie_hot_reset = 1;
            edge_pulse = env.vif.cycle;
            @(negedge env.vif.clk);
            env.vif.pcie_hot_reset = 0;
          end
        join_none
        end_send_train(train, first, on_time);
        while (edge_pulse == 0) env.wait_cycles(1);
        reference = edge_pulse;
      end
      foreach (train[i])
        offsets = {offsets, $sformatf(" %0d", longint'(train[i].arrival) - longint'(reference))};
      $display("flow_reset_commands: %s, requests at offsets%s", kind_name, offsets);
      if (!hep_check::ok(on_time, "flow_reset_commands: train not placed in consecutive cycles"))
        return;

      // The status read is served before the reset and shows queued commands
      edge_read_answer(status_read, status, data);
      if (hep_check::equal(status, STATUS_SC, "PF FC_STATUS read before the reset takes effect")) begin
        $display("flow_reset_commands: %0d free command slots, %0d discarded, when the reset starts",
                 data[4:0], data[47:32]);
        hep_check::ok(data[4:0] < FLOW_FIFO_SLOTS, "no flow command queued when the reset starts");
      end
      if (start != null) begin
        bit [31:0] start_data;
        end_status(start, status, start_data);
        hep_check::equal(status, STATUS_SC, {"status of the write that starts the ", kind_name});
      end

      // Model: commands served before the reset, the reset, then the PF's own
      // commands. VF requests from W + 4 find no function.
      if (vfs_only) begin
        foreach (train[i])
          if (train_window[i] >= 0 && longint'(train[i].arrival) < longint'(reference) + 4)
            env.model.register_write(train_window[i], window_base(train_window[i]) + WINDOW_GO,
                                     go_value(FLOW_OP_INSERT, train_cookie[i]));
        env.model.config_write(0, 12'h158, 32'h0, 4'b0001, env.bus, reference);
        foreach (train[i])
          if (train_window[i] == 0 && longint'(train[i].arrival) >= longint'(reference) + 4)
            env.model.register_write(0, window_base(0) + WINDOW_GO,
                                     go_value(FLOW_OP_INSERT, train_cookie[i]));
      end else if (reset_kind == 0) begin
        env.model.config_write(0, 12'h048, 32'h0000_8000, 4'b0010, env.bus, reference);
      end else begin
        env.model.reset_all();
        env.model.reset_window_all(edge_pulse - 3, 0);
      end
      env.model.forget_history();
      if (!vfs_only) env.model.flow_occupancy_clear();
      env.mac_tx[0].received.delete();
      env.mac_tx[1].received.delete();

      // Back up: every VF window empty, every VF entry gone, and after a PF
      // reset the PF's as well
      if (vfs_only) begin
        env.cfg_write(0, 12'h158, 32'h0000_0019, 4'b0001);
      end else begin
        env.enumerate(2);
        env.enable_function(0);
      end
      for (int f = 1; f <= 2; f++) begin
        longint unsigned ready_cycle;
        bit ready;
        env.wait_vf_ready(f, EDGE_END_WAIT, ready_cycle, ready);
        hep_check::ok(ready, $sformatf("VF %0d still in reset after the %s", f, kind_name));
        env.enable_function(f);
      end
      if (vfs_only) begin
        env.wait_cycles(2000);
        env.flow_results_expect(0, "PF window across the VF Enable clear");
      end
      expect_register(0, window_base(0) + WINDOW_STATUS, FLOW_FIFO_SLOTS, 64'h0000_FFFF_0000_001F,
                      "PF FC_STATUS after the reset, free slots and discards");
      for (int f = 0; f <= 2; f++) begin
        expect_register(f, window_base(f) + WINDOW_RESULT, 0, 64'h8000_0000_0000_0000,
                        $sformatf("FC_RESULT of window %0d after the reset", f));
        expect_register(f, window_base(f) + WINDOW_STATUS, FLOW_FIFO_SLOTS, 64'h1F,
                        $sformatf("free command slots in window %0d after the reset", f));
      end
      if (!vfs_only) begin
        expect_register(0, window_base(0), 0, 64'hFFFF_FFFF_00FF_017F, "PF FC_KEY after the reset");
        for (int i = 1; i < 5; i++)
          expect_register(0, window_base(0) + 20'(8 * i), 0, '1, "PF staging address after the reset");
        expect_register(0, window_base(0) + WINDOW_ACTION, 0, 64'h703, "PF FC_ACTION after the reset");
        flow_reset_map();
      end

      flow_reset_frames();
      env.wait_quiet(20000);
      env.check_all();

      // The table takes keys of before the reset as new ones
      env.flow_command(0, edge_key(2, 10), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h3500);
      env.flow_command(1, edge_key(1, 10), ACT_FORWARD, 0, FLOW_OP_INSERT, 16'h3501);
      flow_reset_frames();
      env.wait_quiet(20000);
      env.check_all();
    endtask

    task flow_reset_map();
      env.instance_map(0, EDGE_VLAN_PF, 0);
      env.instance_map(0, EDGE_VLAN_1, 1);
      env.instance_map(0, EDGE_VLAN_2, 2);
      for (int f = 0; f <= 2; f++) env.default_action(f, ACT_DROP);
    endtask

    // One frame of every key that the test inserts, on its function's VLAN
    task flow_reset_frames();
      flow_key_t keys[$];
      keys.push_back(edge_key(0, 10));
      keys.push_back(edge_key(0, 12));
      key_frames(keys, EDGE_VLAN_PF);
      keys.delete();
      keys.push_back(edge_key(1, 10));
      keys.push_back(edge_key(1, 12));
      key_frames(keys, EDGE_VLAN_1);
      keys.delete();
      for (int n = 10; n <= 13; n++) keys.push_back(edge_key(2, n));
      key_frames(keys, EDGE_VLAN_2);
    endtask

    // =========================================================================
    // imap_write_edges
    // =========================================================================

    // Values of the entry under test: 1 and 2 map VF 1 (which forwards) and
    // VF 2 (which drops), 0 is invalid
    function bit [63:0] map_value(int state);
      return (state == 0) ? 64'h0 : 64'h100 | 64'(state);
    endfunction

    function bit [19:0] map_offset(int port, int vlan);
      return 20'h50000 + 20'(8 * (port * 4096 + vlan));
    endfunction

    // Writes at once after a reset, read back at once, then frames of them
    task imap_first_writes(string when, int old_vlan);
      hep_tlp train[$];
      hep_tlp reads[$];
      bit [63:0] expected[$];
      bit on_time;

      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      train.push_back(edge_write(0, map_offset(1, 4095), map_value(2)));
      train.push_back(edge_write(0, map_offset(0, 0), map_value(1)));
      reads.push_back(edge_read(0, map_offset(1, 4095)));
      reads.push_back(edge_read(0, map_offset(0, 0)));
      reads.push_back(edge_read(0, map_offset(0, old_vlan)));
      foreach (reads[i]) train.push_back(reads[i]);
      expected = '{map_value(2), map_value(1), 0};
      end_send_train(train, env.vif.cycle + 2, on_time);
      env.model.register_write(0, map_offset(1, 4095), map_value(2));
      env.model.register_write(0, map_offset(0, 0), map_value(1));
      foreach (reads[i]) begin
        bit [2:0] status;
        bit [63:0] data;
        edge_read_answer(reads[i], status, data);
        if (hep_check::equal(status, STATUS_SC, {when, ": instance map read status"}))
          hep_check::equal(data & 64'h17F, expected[i],
                           $sformatf("%s: instance map entry read back at once, read %0d", when, i));
      end

      env.enable_function(1);
      env.enable_function(2);
      env.default_action(1, ACT_FORWARD);
      env.default_action(2, ACT_DROP);
      void'(env.send_frame(0, hep_frame::udp4(EDGE_FRAME_BYTES, 12'd0, 32'h0C00_0001, 32'h0C00_0002, 5, 6)));
      void'(env.send_frame(1, hep_frame::udp4(EDGE_FRAME_BYTES, 12'd4095, 32'h0C00_0003, 32'h0C00_0002, 5, 6)));
      void'(env.send_frame(0, hep_frame::udp4(EDGE_FRAME_BYTES, 12'(old_vlan), 32'h0C00_0004, 32'h0C00_0002, 5, 6)));
      env.wait_quiet(20000);
      env.check_all();
    endtask

    // Instance map writes with a read of the entry in the next cycle and a
    // frame of its VLAN whose start of frame is placed from W - 12 to W + 8
    task imap_write_edges();
      hep_frame frames[$];
      int frame_offsets[$];
      int old_states[$];
      int middle_states[$];
      int new_states[$];
      longint unsigned counts_before[3][NUM_COUNTERS];
      longint unsigned counts_after[3][NUM_COUNTERS];
      int used_count[3] = '{0, 0, 0};
      int state = 1;
      int forwarded_before;
      int sweep[$];
      int double_offsets[3] = '{MAP_OLD_UNTIL - 1, MAP_NEW_FROM, MAP_NEW_FROM + 1};
      string either_text = "";
      bit new_bound_seen = 0;
      bit old_bound_seen = 0;

      bring_up(2);
      imap_first_writes("after reset", 7);

      // Entry under test maps VF 1, with frames of four beats back to back
      env.instance_map(0, EDGE_MAP_VLAN, 1);
      env.mac_rx[0].pace = MAC_PACE_BACK_TO_BACK;
      for (int f = 0; f < 3; f++) begin
        longint unsigned values[NUM_COUNTERS];
        bit done;
        env.snapshot(f, values, done);
        foreach (values[c]) counts_before[f][c] = values[c];
      end
      forwarded_before = env.mac_tx[1].received.size();

      for (int k = -12; k <= 8; k++) sweep.push_back(k);
      foreach (sweep[s]) begin
        int next = (state == 1) ? ((s % 4 == 0) ? 0 : 2) : 1;
        imap_attempt(sweep[s], state, -1, next, frames, frame_offsets);
        old_states.push_back(state);
        middle_states.push_back(-1);
        new_states.push_back(next);
        state = next;
      end

      // Two writes in a row: the second decides from its own W + 4, and the
      // old value holds up to W - 8 of the first
      foreach (double_offsets[d]) begin
        int middle = (state == 1) ? 2 : 1;
        int last = (state == 0) ? 2 : 0;
        imap_attempt(double_offsets[d], state, middle, last, frames, frame_offsets);
        old_states.push_back(state);
        middle_states.push_back(middle);
        new_states.push_back(last);
        state = last;
      end
      env.wait_mac_idle(2000);

      // Each frame from its fate: forwarded only through VF 1
      foreach (frames[i]) begin
        bit forwarded = 0;
        int used;
        int offset = frame_offsets[i];
        bit double = middle_states[i] >= 0;
        for (int r = forwarded_before; r < env.mac_tx[1].received.size(); r++)
          if (frames[i].same_bytes(env.mac_tx[1].received[r].bytes)) forwarded = 1;
        if (offset >= MAP_NEW_FROM) begin
          used = new_states[i];
          hep_check::equal(forwarded, used == 1,
                           $sformatf("frame %0d cycles after an instance map write forwarded", offset));
        end else if (offset <= MAP_OLD_UNTIL - (double ? 1 : 0)) begin
          used = old_states[i];
          hep_check::equal(forwarded, used == 1,
                           $sformatf("frame %0d cycles before an instance map write forwarded", -offset));
        end else begin
          hep_check::ok(!double, "frame of a double write placed between its bounds");
          used = forwarded ? 1 : ((old_states[i] == 1) ? new_states[i] : old_states[i]);
          either_text = {either_text, $sformatf(" %0d:%s", offset, (used == new_states[i]) ? "new" : "old")};
        end
        used_count[used]++;
        if (!double && offset == MAP_NEW_FROM) new_bound_seen = 1;
        if (!double && offset == MAP_OLD_UNTIL) old_bound_seen = 1;
      end
      $display("imap_write_edges: frames between the bounds used%s", either_text);
      hep_check::ok(new_bound_seen, "no frame started in the first cycle bound to the new instance map value");
      hep_check::ok(old_bound_seen, "no frame started in the last cycle bound to the old instance map value");
      hep_check::equal(env.mac_tx[1].received.size() - forwarded_before, used_count[1],
                       "frames forwarded during the instance map writes");

      // Counters of the three rows follow each frame's fate
      for (int f = 0; f < 3; f++) begin
        longint unsigned values[NUM_COUNTERS];
        bit done;
        env.snapshot(f, values, done);
        foreach (values[c]) counts_after[f][c] = values[c];
      end
      hep_check::equal(counts_after[0][CNT_DROP_NO_INSTANCE] - counts_before[0][CNT_DROP_NO_INSTANCE], used_count[0],
                       "no instance drops of the frames under test");
      hep_check::equal(counts_after[1][CNT_RX_FORWARDED] - counts_before[1][CNT_RX_FORWARDED], used_count[1],
                       "frames under test forwarded by VF 1");
      hep_check::equal(counts_after[2][CNT_DROP_FLOW] - counts_before[2][CNT_DROP_FLOW], used_count[2],
                       "frames under test dropped by VF 2");

      // The same at once after a PF FLR, which empties every entry
      env.mac_rx[0].pace = MAC_PACE_GAP;
      env.instance_map(0, 9, 1);
      env.model.forget_history();
      env.mac_tx[0].received.delete();
      env.mac_tx[1].received.delete();
      env.cfg_write(0, 12'h048, 32'h0000_8000, 4'b0010);
      env.enumerate(2);
      env.enable_function(0);
      imap_first_writes("after a PF FLR", 9);
      expect_register(0, map_offset(0, EDGE_MAP_VLAN), 0, 64'h17F, "entry under test after a PF FLR");
    endtask

    // One write (middle -1) or two, the first in cycle W, the entry read in
    // the next cycle, and a frame whose start of frame is offset cycles after
    // the last write
    task imap_attempt(int offset, int old_state, int middle, int last, ref hep_frame frames[$],
                      ref int frame_offsets[$]);
      hep_tlp train[$];
      hep_tlp read;
      hep_tlp last_write;
      hep_frame frame;
      bit on_time;
      bit [2:0] status;
      bit [63:0] data;
      longint unsigned first;
      bit [19:0] entry = map_offset(0, EDGE_MAP_VLAN);

      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      first = env.vif.cycle + 40;
      if (middle >= 0) train.push_back(edge_write(0, entry, map_value(middle)));
      last_write = edge_write(0, entry, map_value(last));
      train.push_back(last_write);
      read = edge_read(0, entry);
      train.push_back(read);

      frame = hep_frame::udp4(EDGE_FRAME_BYTES, 12'(EDGE_MAP_VLAN), 32'h0D00_0000 + 32'(frames.size()),
                              32'h0D00_1000, 16'(100 + frames.size()), 16'd200);
      frame.not_before = first + longint'((middle >= 0) ? 1 : 0) + longint'(offset);
      env.mac_rx[0].send(frame);
      end_send_train(train, first, on_time);
      while (env.mac_rx[0].busy()) env.wait_cycles(1);
      hep_check::ok(on_time, "instance map train not placed in consecutive cycles");

      edge_read_answer(read, status, data);
      if (hep_check::equal(status, STATUS_SC, "instance map read status"))
        hep_check::equal(data & 64'h17F, map_value(last),
                         "instance map entry read in the cycle after its write");
      env.model.register_write(0, entry, map_value(last));
      frames.push_back(frame);
      frame_offsets.push_back(int'(longint'(frame.sof_cycle) - longint'(last_write.arrival)));
      env.wait_cycles(EDGE_MAP_SPACING);
    endtask

    // =========================================================================
    // tx_holdoff_order
    // =========================================================================

    // Descriptors of a TX ring of f, each frame marked with its pair and index
    task order_fill(int f, int pair, bit [63:0] ring_base, bit [63:0] buffers,
                    ref bit [63:0] slots[$]);
      slots.delete();
      for (int i = 0; i < ORDER_FRAMES; i++) begin
        bit [63:0] buffer = buffers + 64'(i) * 4096;
        bit [63:0] phys = env.tables[f].map_buffer(buffer, ORDER_LENGTH, 1, 0);
        walk_result_t slot;
        for (int b = 0; b < ORDER_LENGTH; b++) env.host.write8(phys + b, 8'(b * 7 + i * 3 + pair));
        env.host.write8(phys, 8'(pair));
        env.host.write8(phys + 1, 8'(i));
        env.host.write8(phys + 2, 8'(i >> 8));
        env.host.write8(phys + 3, 8'hA5);
        env.write_descriptor(f, ring_base, i, buffer, ORDER_LENGTH);
        slot = hep_page_table::walk(env.host, env.tables[f].root, env.tables[f].levels,
                                    ring_base + 16 * i, ACCESS_READ, 1);
        slots.push_back(slot.phys);
      end
    endtask

    // Frames of pair on port in ring order, each once, and every descriptor
    // written back once
    function void order_check(int port, int pair, const ref bit [63:0] slots[$]);
      int next = 0;
      foreach (env.mac_tx[port].received[i]) begin
        hep_frame frame = env.mac_tx[port].received[i];
        int index;
        if (frame.length() != ORDER_LENGTH || frame.bytes[3] != 8'hA5 || frame.bytes[0] != pair)
          continue;
        index = int'({frame.bytes[2], frame.bytes[1]});
        hep_check::ok(index == next, $sformatf("pair %0d sent descriptor %0d where %0d was next in ring order",
                                               pair, index, next));
        next = index + 1;
      end
      hep_check::equal(next, ORDER_FRAMES, $sformatf("frames of pair %0d sent in ring order", pair));
      foreach (slots[i]) begin
        int writes = 0;
        foreach (env.host.writes[w])
          if (env.host.writes[w].address <= slots[i] + 11 &&
              slots[i] + 11 < env.host.writes[w].address + env.host.writes[w].bytes.size())
            writes++;
        hep_check::equal(writes, 1, $sformatf("writebacks of pair %0d descriptor %0d", pair, i));
      end
    endfunction

    // Frames of a TX ring of its own driver that left port in [from, to)
    function int order_sent(int port, int length, longint unsigned from, longint unsigned to);
      int count = 0;
      foreach (env.mac_tx[port].received[i])
        if (env.mac_tx[port].received[i].length() == length &&
            env.mac_tx[port].received[i].done_cycle >= from && env.mac_tx[port].received[i].done_cycle < to)
          count++;
      return count;
    endfunction

    // Sequence numbers of the driver's frames on port rise by one
    function void order_driver_check(int port, int length);
      longint signed previous = -1;
      foreach (env.mac_tx[port].received[i]) begin
        hep_frame frame = env.mac_tx[port].received[i];
        longint unsigned number;
        if (frame.length() != length) continue;
        number = txq_sequence(frame);
        if (previous >= 0)
          hep_check::equal(number, previous + 1, $sformatf("frame sequence of the other ring on port %0d", port));
        previous = longint'(number);
      end
    endfunction

    // Two TX rings of VF 1 on port 0 with more descriptors than TX DMA takes,
    // while port 0's MAC holds off. +TX_CASE=0 holds it once and has VF 3
    // sending on port 1. +TX_CASE=1 holds it again and again while a ring of
    // VF 2 on port 0 keeps being posted.
    task tx_holdoff_order();
      int tx_case = 0;
      int other_func;
      int other_port;
      int pairs[2] = '{2, 3};
      bit [63:0] slots[2][$];
      bit [63:0] buffer_phys[$];
      hep_driven_ring other;
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned hold_start;
      longint unsigned warm_start;
      int taken = 0;

      void'($value$plusargs("TX_CASE=%d", tx_case));
      other_func = (tx_case == 0) ? 3 : 2;
      other_port = (tx_case == 0) ? 1 : 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.mac_tx[p].ready_percent = 100;
        env.mac_tx[p].line_rate = 1;
      end
      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(other_func);
      if (other_port == 1) env.mmio_write(0, 20'h98000 + 20'(8 * other_func), 1);
      driver = new(env);
      driver.tx_length_min = ORDER_OTHER_LENGTH;
      driver.tx_length_max = ORDER_OTHER_LENGTH;
      load_ring(other_func, 0, 1, 7, ORDER_OTHER_WINDOW, ORDER_OTHER_LENGTH, 4096, 0, other);
      foreach (pairs[r]) begin
        bit [63:0] base = env.ring_memory(1, pair_ring_iova(pairs[r], 1), 7);
        bit [63:0] buffers = pair_buffer_iova(pairs[r], 1);
        env.queue_assign(pairs[r], 1, r);
        env.ring_setup(pairs[r], 1, base, 7, 1, 1);
        order_fill(1, pairs[r], base, buffers, slots[r]);
        for (int i = 0; i < ORDER_FRAMES; i++) begin
          bit [63:0] phys;
          void'(env.model.translate_quiet(1, buffers + 64'(i) * 4096, ACCESS_READ, phys));
          buffer_phys.push_back(phys);
        end
      end
      env.wait_cycles(2000);
      warm_start = env.vif.cycle;

      // The other ring runs until its buffers are recycled and their pages
      // walked, so that the windows below see no cold start
      fork
        driver.run();
      join_none
      driver.fill(other);
      while (other.written_back < 2 * ORDER_OTHER_WINDOW && env.vif.cycle < warm_start + ORDER_WARM_WAIT)
        env.wait_cycles(16);
      hep_check::ok(other.written_back >= 2 * ORDER_OTHER_WINDOW,
                    $sformatf("VF %0d wrote back %0d frames before the hold", other_func, other.written_back));

      // Port 0 held off before VF 1 posts
      env.mac_tx[0].ready_percent = 0;
      hold_start = env.vif.cycle;
      foreach (pairs[r]) env.ring_tail(pairs[r], 1, ORDER_FRAMES);

      if (tx_case == 0) begin
        string counts = "";
        for (longint unsigned t = hold_start; t + ORDER_WINDOW <= hold_start + ORDER_HOLD; t += ORDER_WINDOW) begin
          int sent;
          env.wait_cycles(ORDER_WINDOW);
          sent = order_sent(1, ORDER_OTHER_LENGTH, t, t + ORDER_WINDOW);
          counts = {counts, $sformatf(" %0d", sent)};
          hep_check::ok(sent >= ORDER_OTHER_FLOOR,
                        $sformatf("VF 3 sent %0d frames on port 1 from %0d to %0d cycles into port 0's hold, fewer than %0d",
                                  sent, t - hold_start, t - hold_start + ORDER_WINDOW, ORDER_OTHER_FLOOR));
        end
        $display("tx_holdoff_order: frames of VF 3 on port 1 in each %0d cycles of the hold:%s", ORDER_WINDOW, counts);
      end else begin
        for (int t = 0; t < ORDER_TOGGLES; t++) begin
          env.wait_cycles(3000);
          env.mac_tx[0].ready_percent = 100;
          env.wait_cycles(1000);
          env.mac_tx[0].ready_percent = 0;
        end
        env.wait_cycles(3000);
      end

      // TX DMA has taken only part of VF 1's frames
      foreach (env.monitor.read_log[i])
        if (env.monitor.read_log[i].requester_id[7:0] == 1)
          foreach (buffer_phys[b])
            if (env.monitor.read_log[i].first_byte() == buffer_phys[b]) taken++;
      $display("tx_holdoff_order: case %0d, %0d of VF 1's %0d frames read by the end of the last hold, %0d frames of VF %0d sent",
               tx_case, taken, 2 * ORDER_FRAMES, order_sent(other_port, ORDER_OTHER_LENGTH, 0, NEVER),
               other_func);
      hep_check::ok(taken < 2 * ORDER_FRAMES, "TX DMA took every frame of VF 1 while port 0 was held");
      if (tx_case == 1)
        hep_check::ok(order_sent(0, ORDER_OTHER_LENGTH, hold_start, env.vif.cycle) > 0,
                      "VF 2 sent nothing on port 0 between the holds");

      env.mac_tx[0].ready_percent = 100;
      load_drain(200000);
      while (!env.board.tx_rings_complete() && env.vif.cycle < hold_start + 400000) env.wait_cycles(16);
      load_checks(3, drops);
      foreach (pairs[r]) begin
        order_check(0, pairs[r], slots[r]);
        expect_register(0, 20'h20000 + 20'(64 * pairs[r]) + 20'h30, ORDER_FRAMES, 64'hFFF,
                        $sformatf("TX HEAD of pair %0d", pairs[r]));
      end
      order_driver_check(other_port, ORDER_OTHER_LENGTH);
      $display("tx_holdoff_order: case %0d, %0d frames on port 0 and %0d on port 1; drops by reason:%s",
               tx_case, env.mac_tx[0].received.size(), env.mac_tx[1].received.size(), drop_text(drops));
    endtask
