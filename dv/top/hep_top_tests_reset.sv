// =============================================================================
// hep_top_tests_reset.sv : requests at the end of function resets
// =============================================================================

    typedef enum int {
      END_PF_FLR,
      END_HOT_RESET,
      END_VF_FLR,
      END_VF_ENABLE
    } end_reset_e;

    typedef enum int {
      END_CFG_READ,
      END_MMIO_READ,
      END_MMIO_WRITE,
      END_DOORBELL
    } end_access_e;

    // Completion statuses
    localparam bit [2:0] STATUS_SC  = 3'b000;
    localparam bit [2:0] STATUS_UR  = 3'b001;
    localparam bit [2:0] STATUS_CRS = 3'b010;

    // Configuration reads around the access, and the attempts at one reset
    localparam int TRAIN_BEFORE   = 4;
    localparam int TRAIN_AFTER    = 3;
    localparam int END_ATTEMPTS   = 12;
    localparam int END_GUESS      = 40;

    // Register offsets and values used by the checks
    localparam bit [19:0] VF_MSIX_DATA_0 = 20'h01008;
    localparam bit [19:0] VF_RX_TAIL_0   = 20'h00418;
    localparam bit [19:0] PF_RX_TAIL_0   = 20'h20018;
    localparam bit [31:0] WRITE_VALUE    = 32'h5A5A_0001;
    localparam bit [31:0] COMMAND_RESET  = 32'h0010_0000;

    // Cycle of the hot reset pulse or of the write that starts a reset, in the
    // units of hep_tlp.cycle (a request picked then is sampled with the pulse)
    longint unsigned end_start;

    task run_reset(string name, output bit known);
      known = 1;
      case (name)
        "reset_end_access": reset_end_access();
        "quiesce_offset":   quiesce_offset();
        "reset_vf_enable_clear_ur": reset_vf_enable_clear_ur();
        "reset_overlap_end":        reset_overlap_end();
        default:            known = 0;
      endcase
    endtask

    // =========================================================================
    // Requests of the train
    // =========================================================================

    function int end_target(end_reset_e kind);
      return (kind inside {END_PF_FLR, END_HOT_RESET}) ? 0 : 1;
    endfunction

    function hep_tlp end_cfg_read(int f, bit [11:0] offset);
      int tag = env.rc.allocate_tag();
      return hep_tlp::config_request(0, 0, {env.bus, 8'(f)}, offset, 0, 4'hF,
                                     env.rc.requester_id, 8'(tag));
    endfunction

    function hep_tlp end_access_request(end_access_e access, int f);
      byte unsigned bytes[$];
      case (access)
        END_CFG_READ:  return end_cfg_read(f, 12'h004);
        END_MMIO_READ: begin
          int tag = env.rc.allocate_tag();
          return hep_tlp::mem_read(env.bar_address(f, 20'h0), 4, env.rc.requester_id, 8'(tag));
        end
        END_MMIO_WRITE: begin
          bit [19:0] offset = (f == 0) ? 20'h00010 : VF_MSIX_DATA_0;
          for (int i = 0; i < 4; i++) bytes.push_back(WRITE_VALUE[8*i+:8]);
          return hep_tlp::mem_write(env.bar_address(f, offset), bytes, env.rc.requester_id);
        end
        default: begin
          bit [19:0] offset = (f == 0) ? PF_RX_TAIL_0 : VF_RX_TAIL_0;
          for (int i = 0; i < 4; i++) bytes.push_back(8'(i == 0 ? 5 : 0));
          return hep_tlp::mem_write(env.bar_address(f, offset), bytes, env.rc.requester_id);
        end
      endcase
    endfunction

    // Sends the TLPs so that the first is picked in cycle first and the rest in
    // the cycles after it. Returns 0 when one missed its cycle.
    task end_send_train(hep_tlp train[$], longint unsigned first, output bit on_time);
      on_time = 0;
      if (env.vif.cycle + 1 > first) return;
      while (env.vif.cycle + 1 < first) @(negedge env.vif.clk);
      #1;
      foreach (train[i]) env.rc.send(train[i]);
      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      on_time = 1;
      foreach (train[i])
        if (train[i].cycle != first + i) on_time = 0;
    endtask

    task end_status(hep_tlp request, output bit [2:0] status, output bit [31:0] data);
      hep_tlp completion;
      env.rc.wait_completion(request.tag, env.completion_timeout, completion);
      status = 3'b111;
      data = 0;
      if (!hep_check::ok(completion != null, $sformatf("no completion for %s",
                                                     request.describe())))
        return;
      status = completion.status;
      for (int i = 0; i < 4 && i < completion.data.size(); i++) data[8*i+:8] = completion.data[i];
      if (status == STATUS_CRS)
        hep_check::ok(completion.fmt_type == FT_CPL, "CRS completion carries data");
    endtask

    // =========================================================================
    // Resets
    // =========================================================================

    task end_setup(end_reset_e kind);
      bring_up(2);
      vf_up(1);
      rx_ring_up(1, 2, 0, 5, 0, ring_iova, buffer_iova, 0);
      env.wait_cycles(2000);
    endtask

    // Brings the block back to the state of end_setup after a reset has ended
    task end_restore(end_reset_e kind);
      case (kind)
        END_PF_FLR, END_HOT_RESET: begin
          env.model.reset_all();
          env.enumerate(2);
          env.enable_function(0);
          env.enable_function(1);
        end
        END_VF_FLR: env.enable_function(1);
        default: ;
      endcase
      env.wait_cycles(3000);
    endtask

    // Starts the reset without waiting for the completions of its writes,
    // which are returned in started
    task end_start_reset(end_reset_e kind, output hep_tlp started[$]);
      started.delete();
      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      case (kind)
        END_HOT_RESET: begin
          @(negedge env.vif.clk);
          env.vif.pcie_hot_reset = 1;
          end_start = env.vif.cycle;
          @(negedge env.vif.clk);
          env.vif.pcie_hot_reset = 0;
          return;
        end
        END_PF_FLR, END_VF_FLR: begin
          int tag = env.rc.allocate_tag();
          started.push_back(hep_tlp::config_request(1, 0, {env.bus, 8'(end_target(kind))},
                                                    12'h048, 32'h0000_8000, 4'b0010,
                                                    env.rc.requester_id, 8'(tag)));
        end
        default: begin
          // VF Enable cleared and set again by back-to-back writes
          int tag = env.rc.allocate_tag();
          started.push_back(hep_tlp::config_request(1, 0, {env.bus, 8'h00}, 12'h158,
                                                    32'h0000_0000, 4'b0001,
                                                    env.rc.requester_id, 8'(tag)));
          tag = env.rc.allocate_tag();
          started.push_back(hep_tlp::config_request(1, 0, {env.bus, 8'h00}, 12'h158,
                                                    32'h0000_0019, 4'b0001,
                                                    env.rc.requester_id, 8'(tag)));
        end
      endcase
      @(negedge env.vif.clk);
      #1;
      foreach (started[i]) env.rc.send(started[i]);
      while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
      end_start = started[0].cycle;
    endtask

    task end_check_started(hep_tlp started[$]);
      foreach (started[i]) begin
        bit [2:0] status;
        bit [31:0] data;
        end_status(started[i], status, data);
        hep_check::equal(status, STATUS_SC, "status of a write that starts or ends the reset");
      end
    endtask

    // Coarse end of the reset: one configuration read at a time until one
    // answers with SC. Returns the cycle of that read, counted from the start.
    task end_measure(end_reset_e kind, output int first_sc);
      hep_tlp started[$];
      longint unsigned deadline;
      first_sc = -1;
      end_start_reset(kind, started);
      deadline = env.vif.cycle + 20000;
      while (first_sc < 0 && env.vif.cycle < deadline) begin
        hep_tlp request = end_cfg_read(end_target(kind), 12'h000);
        bit [2:0] status;
        bit [31:0] data;
        env.rc.send(request);
        end_status(request, status, data);
        // Reads within 3 cycles of the write are served before the reset
        if (kind != END_HOT_RESET && request.cycle < end_start + 4) continue;
        if (status == STATUS_SC) first_sc = int'(request.cycle - end_start);
        else hep_check::equal(status, STATUS_CRS, "configuration read during the reset");
      end
      end_check_started(started);
      hep_check::ok(first_sc > 0, $sformatf("%s never ended", kind.name()));
      $display("reset_end_access: %s, first SC configuration read %0d cycles after the start",
               kind.name(), first_sc);
      env.wait_cycles(2000);
      end_restore(kind);
    endtask

    // =========================================================================
    // One attempt: configuration reads around the access, with the access in
    // the cycle guessed to be the first one after the reset
    // =========================================================================

    task end_attempt(end_reset_e kind, end_access_e access, int guess, output int found,
                     output bit hit, output bit exact);
      int f = end_target(kind);
      hep_tlp started[$];
      hep_tlp train[$];
      bit on_time;
      bit [2:0] status[$];
      bit [31:0] data[$];
      bit served;
      bit known;
      int crs_max;
      int sc_min;

      hit = 0;
      exact = 0;
      found = guess;
      end_start_reset(kind, started);
      for (int i = 0; i < TRAIN_BEFORE; i++) train.push_back(end_cfg_read(f, 12'h000));
      train.push_back(end_access_request(access, f));
      for (int i = 0; i < TRAIN_AFTER; i++) train.push_back(end_cfg_read(f, 12'h000));
      end_send_train(train, end_start + longint'(guess - TRAIN_BEFORE), on_time);
      end_check_started(started);
      foreach (train[i]) begin
        bit [2:0] one_status = STATUS_SC;
        bit [31:0] one_data = 0;
        if (train[i].tlp_class() == TLP_CLASS_NON_POSTED && train[i].cycle > 0)
          end_status(train[i], one_status, one_data);
        status.push_back(one_status);
        data.push_back(one_data);
      end
      env.wait_cycles(4000);
      if (!on_time) begin
        $display("reset_end_access: train missed its cycles, attempt repeated later");
        found = guess + TRAIN_BEFORE;
        end_restore(kind);
        return;
      end

      // The access's own answer, where it tells the two sides apart
      known = 1;
      served = 0;
      case (access)
        END_CFG_READ: served = status[TRAIN_BEFORE] == STATUS_SC;
        END_MMIO_READ: begin
          if (f == 0) known = 0;
          else served = status[TRAIN_BEFORE] == STATUS_SC;
        end
        default: begin
          bit [31:0] device_status;
          bit [2:0] cfg_status;
          hep_tlp request = end_cfg_read(f, 12'h048);
          env.rc.send(request);
          end_status(request, cfg_status, device_status);
          if (f == 0) known = 0;
          else served = !device_status[19];
        end
      endcase

      // The end from the configuration reads around the access. Every CRS
      // must come before every SC.
      crs_max = -1000;
      sc_min = 1000;
      foreach (train[i]) begin
        int position = guess - TRAIN_BEFORE + i;
        if (i == TRAIN_BEFORE) continue;
        if (status[i] == STATUS_CRS && position > crs_max) crs_max = position;
        if (status[i] == STATUS_SC && position < sc_min) sc_min = position;
        hep_check::ok(status[i] inside {STATUS_CRS, STATUS_SC},
                      $sformatf("configuration read status %0d around the end", status[i]));
      end
      hep_check::ok(crs_max < sc_min, "CRS after SC in the reads around the end");
      if (known && guess < crs_max)
        hep_check::ok(!served, "access before a CRS read answered as out of reset");
      if (known && guess > sc_min)
        hep_check::ok(served, "access after an SC read answered as in reset");
      if (sc_min == 1000) begin
        found = guess + TRAIN_AFTER + 2;
      end else if (crs_max == -1000) begin
        found = guess - TRAIN_BEFORE - 2;
      end else if (sc_min == crs_max + 1) begin
        found = sc_min;
        hit = (sc_min == guess);
        exact = hit;
      end else if (crs_max == guess - 1 && sc_min == guess + 1) begin
        // The end is the access's cycle or the next one
        if (known && !served) found = guess + 1;
        else begin
          hit = 1;
          exact = known;
        end
      end

      if (!hit) begin
        string seen = "";
        foreach (status[i]) seen = {seen, $sformatf(" %0d", status[i])};
        $display("reset_end_access: %s, %s at %0d missed the end, statuses%s, next at %0d",
                 kind.name(), access.name(), guess, seen, found);
      end else begin
        $display("reset_end_access: %s, %s %0d cycles after the start%s", kind.name(),
                 access.name(), guess,
                 exact ? ", the first cycle after the end" :
                         ", in the first cycle after the end or the last one before it");
        end_check_answer(kind, access, status[TRAIN_BEFORE], data[TRAIN_BEFORE]);
      end
      end_restore(kind);
    endtask

    // The answer the specification gives in the first cycle after the end
    task end_check_answer(end_reset_e kind, end_access_e access, bit [2:0] status,
                          bit [31:0] data);
      int f = end_target(kind);
      bit [63:0] value;
      bit [2:0] read_status;
      case (access)
        END_CFG_READ: begin
          hep_check::equal(status, STATUS_SC, "CfgRd0 in the first cycle after the reset");
          hep_check::equal(data, COMMAND_RESET, "Command and Status at their reset values");
        end
        END_MMIO_READ: begin
          if (f == 0) begin
            hep_check::equal(status, STATUS_UR, "PF MMIO read after the reset, BAR cleared");
          end else begin
            hep_check::equal(status, STATUS_SC, "VF MMIO read in the first cycle after the reset");
            hep_check::equal(data[6:0], 7'(f), "VF_ID in the first cycle after the reset");
          end
        end
        END_MMIO_WRITE: begin
          if (f != 0) begin
            env.mmio_read_raw(env.bar_address(f, VF_MSIX_DATA_0), 4, value, read_status);
            hep_check::equal(read_status, STATUS_SC, "read back of the VF MSI-X entry");
            hep_check::equal(value[31:0], WRITE_VALUE, "VF MSI-X write in the first cycle taken");
          end
        end
        default: begin
          if (f != 0) begin
            env.mmio_read_raw(env.bar_address(f, VF_RX_TAIL_0), 8, value, read_status);
            hep_check::equal(read_status, STATUS_SC, "read back of the VF RX_TAIL");
            hep_check::equal(value, 0, "doorbell of a ring that the reset disabled ignored");
          end
        end
      endcase
    endtask

    // PF memory after a PF reset, once the host has enabled it again: the
    // write and the doorbell of the train left no trace
    task end_check_pf_memory(end_access_e access);
      bit [63:0] value;
      if (access == END_MMIO_WRITE) begin
        env.mmio_read(0, 20'h00010, value);
        hep_check::equal(value, 0, "SCRATCH after a write in the first cycle after the reset");
      end else if (access == END_DOORBELL) begin
        env.mmio_read(0, PF_RX_TAIL_0, value);
        hep_check::equal(value, 0, "RX_TAIL after a doorbell in the first cycle after the reset");
      end
    endtask

    // =========================================================================
    // reset_end_access
    // =========================================================================

    // +END_RESET selects the reset (0 PF FLR, 1 hot reset, 2 VF FLR, 3 VF Enable
    // set again while the VF resets run). Each access kind is placed in the
    // first cycle after the end, found from the configuration reads around it.
    task reset_end_access();
      int reset_index = 0;
      end_reset_e kind;
      int guess = END_GUESS;
      void'($value$plusargs("END_RESET=%d", reset_index));
      kind = end_reset_e'(reset_index);
      end_setup(kind);
      end_measure(kind, guess);
      guess = (guess > TRAIN_BEFORE + 1) ? guess - 1 : TRAIN_BEFORE + 1;
      for (int a = 0; a < 4; a++) begin
        end_access_e access = end_access_e'(a);
        bit hit = 0;
        bit exact = 0;
        int attempts = 0;
        while (!hit && attempts < END_ATTEMPTS) begin
          int found;
          end_attempt(kind, access, guess, found, hit, exact);
          if (!hit) guess = (found > TRAIN_BEFORE + 1) ? found : TRAIN_BEFORE + 1;
          attempts++;
        end
        hep_check::ok(hit, $sformatf("%s never placed in the first cycle after %s in %0d attempts",
                                     access.name(), kind.name(), attempts));
        if (end_target(kind) == 0) end_check_pf_memory(access);
      end
    endtask

    // =========================================================================
    // quiesce_offset
    // =========================================================================

    // A PF FLR (+QUIESCE_CASE=0) or a hot reset (+QUIESCE_CASE=1) that lands
    // +OFFSET cycles after the quiesce of VF 1 started, with the VF's walk and
    // descriptor reads held. Case 0 starts that quiesce with a VF FLR, case 1
    // with a VF Enable clear, and keeps RX traffic to the PF running.
    task quiesce_offset();
      int offset = 0;
      int quiesce_case = 0;
      int q = 2;
      longint unsigned started_at;
      void'($value$plusargs("OFFSET=%d", offset));
      void'($value$plusargs("QUIESCE_CASE=%d", quiesce_case));
      bring_up(2);
      env.fault_queue_setup();
      vf_up(1);
      env.instance_map(0, 100, 1);
      env.instance_map(0, 200, 0);
      env.default_action(1, ACT_DELIVER, 0);
      env.default_action(0, ACT_DELIVER, 0);
      rx_ring_up(1, q, 0, 5, 0, ring_iova, buffer_iova, 0);
      for (int i = 0; i < 16; i++) begin
        void'(env.tables[1].map_buffer(buffer_iova + 64'(i) * 16384, MAX_FRAME_BYTES));
        env.write_descriptor(1, ring_iova, i, buffer_iova + 64'(i) * 16384, MAX_FRAME_BYTES);
      end
      rx_ring_up(0, 0, 0, 10, 1000, ring_iova, buffer_iova + 64'h100_0000, 2048);
      env.wait_cycles(2000);

      // The VF's reads are held from here, with frames for it and the PF
      env.responder.hold_function[1] = 1;
      env.ring_tail(q, 0, 16);
      env.mac_rx[0].pace = MAC_PACE_LINE_RATE;
      for (int i = 0; i < 6; i++) begin
        void'(env.send_frame(0, hep_frame::udp4(1500, 100, $urandom, $urandom, 1, 2)));
        void'(env.send_frame(0, hep_frame::udp4(600, 200, $urandom, $urandom, 1, 2)));
      end
      env.wait_cycles(300);
      hep_check::ok(env.responder.held_count() > 0, "no read of VF 1 held before the reset");

      // PF frames at line rate through both resets, so that some reach RX DMA
      // while the PF's quiesce is acknowledged
      feed_stop = 0;
      fork
        while (!feed_stop) begin
          if (env.mac_rx[0].queue.size() < 4)
            void'(env.send_frame(0, hep_frame::udp4(300, 200, $urandom, $urandom, 1, 2)));
          env.wait_cycles(1);
        end
      join_none

      // First reset, then the second one OFFSET cycles into its quiesce. A
      // configuration write sampled in cycle W sets its pending flag in W + 8
      // and starts the quiesce in W + 9, and a hot reset pulse in cycle H sets
      // the flag in H + 1.
      begin
        hep_tlp started[$];
        int tag = env.rc.allocate_tag();
        started.push_back(hep_tlp::config_request(1, 0, {env.bus, 8'(quiesce_case == 0 ? 1 : 0)},
                                                  (quiesce_case == 0) ? 12'h048 : 12'h158,
                                                  (quiesce_case == 0) ? 32'h0000_8000 :
                                                                        32'h0000_0008,
                                                  (quiesce_case == 0) ? 4'b0010 : 4'b0001,
                                                  env.rc.requester_id, 8'(tag)));
        while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
        @(negedge env.vif.clk);
        #1;
        env.rc.send(started[0]);
        end_start = env.vif.cycle + 1;
        started_at = end_start + 9;
        if (quiesce_case == 0) begin
          hep_tlp flr;
          tag = env.rc.allocate_tag();
          flr = hep_tlp::config_request(1, 0, {env.bus, 8'h00}, 12'h048, 32'h0000_8000, 4'b0010,
                                        env.rc.requester_id, 8'(tag));
          started.push_back(flr);
          while (env.vif.cycle + 1 < started_at + longint'(offset) - 8) begin
            @(negedge env.vif.clk);
            #1;
          end
          env.rc.send(flr);
        end else begin
          while (env.vif.cycle < started_at + longint'(offset) - 1) @(negedge env.vif.clk);
          env.vif.pcie_hot_reset = 1;
          hep_check::equal(env.vif.cycle + 1, started_at + longint'(offset),
                           "cycle of the hot reset pending flag");
          @(negedge env.vif.clk);
          env.vif.pcie_hot_reset = 0;
        end
        while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
        hep_check::equal(started[0].cycle, end_start, "cycle of the first reset's write");
        if (quiesce_case == 0)
          hep_check::equal(started[1].cycle + 8, started_at + longint'(offset),
                           "cycle of the PF FLR pending flag");
        fork
          end_check_started(started);
        join_none
      end
      $display("quiesce_offset: case %0d, second reset %0d cycles into the quiesce of VF 1",
               quiesce_case, offset);
      env.wait_cycles(600);
      env.responder.hold_function.delete(1);
      env.wait_cycles(3000);
      feed_stop = 1;
      env.wait_cycles(5000);
      env.mac_rx[0].queue.delete();

      // The block comes back: a PF configuration read answers with SC
      begin
        hep_tlp request = end_cfg_read(0, 12'h000);
        bit [2:0] status;
        bit [31:0] data;
        env.rc.send(request);
        end_status(request, status, data);
        hep_check::equal(status, STATUS_SC, "PF configuration read after both resets");
        hep_check::equal(data, 32'h0100_ABCD, "PF vendor and device ID after both resets");
      end
    endtask

    // =========================================================================
    // reset_vf_enable_clear_ur
    // =========================================================================

    function hep_tlp end_cfg_write(int f, bit [11:0] offset, bit [31:0] value, bit [3:0] be);
      int tag = env.rc.allocate_tag();
      return hep_tlp::config_request(1, 0, {env.bus, 8'(f)}, offset, value, be,
                                     env.rc.requester_id, 8'(tag));
    endfunction

    function hep_tlp vf_enable_write(bit enable);
      return end_cfg_write(0, 12'h158, enable ? 32'h0000_0019 : 32'h0000_0000, 4'b0001);
    endfunction

    // Statuses of the non-posted requests of a train, in order
    task train_statuses(hep_tlp train[$], output bit [2:0] status[$], output bit [31:0] data[$]);
      status.delete();
      data.delete();
      foreach (train[i]) begin
        bit [2:0] one_status;
        bit [31:0] one_data;
        end_status(train[i], one_status, one_data);
        status.push_back(one_status);
        data.push_back(one_data);
      end
    endtask

    // Configuration reads and writes to VF 1 in the cycles after the write that
    // clears VF Enable, then further requests while the VFs' resets run on
    task reset_vf_enable_clear_ur();
      bring_up(2);
      vf_up(1);
      env.wait_cycles(2000);
      for (int round = 0; round < 2; round++) begin
        hep_tlp train[$];
        bit [2:0] status[$];
        bit [31:0] data[$];
        bit on_time = 0;
        int attempts = 0;

        // The clear in cycle W and seven requests to VF 1 in W + 1 to W + 7
        while (!on_time && attempts < 4) begin
          train.delete();
          train.push_back(vf_enable_write(0));
          for (int i = 1; i < 8; i++)
            train.push_back(((i + round) % 2) ? end_cfg_read(1, 12'h000) :
                                                end_cfg_write(1, 12'h004, 32'h0000_0004, 4'h3));
          while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
          end_send_train(train, env.vif.cycle + 4, on_time);
          train_statuses(train, status, data);
          attempts++;
          if (!on_time) begin
            $display("reset_vf_enable_clear_ur: train missed its cycles, repeated");
            restore_vf_enable();
          end
        end
        if (!hep_check::ok(on_time, "train after the VF Enable clear never placed")) return;
        end_start = train[0].cycle;
        hep_check::equal(status[0], STATUS_SC, "write that clears VF Enable");
        for (int i = 1; i < 8; i++) begin
          bit [2:0] expected = (i < 4) ? STATUS_SC : STATUS_UR;
          hep_check::equal(status[i], expected,
                           $sformatf("%s to VF 1 arriving %0d cycles after the VF Enable clear",
                                     train[i].name(), i));
          if (i < 4 && train[i].fmt_type == FT_CFGRD0 && status[i] == STATUS_SC)
            hep_check::equal(data[i], 32'hFFFF_FFFF, "VF 1 IDs before the clear takes effect");
        end
        $display("reset_vf_enable_clear_ur: round %0d, statuses W+1 to W+7: %0d %0d %0d %0d %0d %0d %0d",
                 round, status[1], status[2], status[3], status[4], status[5], status[6], status[7]);

        // Later requests, while the resets may still run and after they end
        foreach (after_clear[i]) begin
          hep_tlp request;
          bit [2:0] one_status;
          bit [31:0] one_data;
          while (env.vif.cycle < end_start + after_clear[i]) env.wait_cycles(1);
          request = (i % 2) ? end_cfg_write(1, 12'h004, 32'h0000_0006, 4'h3) : end_cfg_read(1, 12'h004);
          env.rc.send(request);
          end_status(request, one_status, one_data);
          hep_check::equal(one_status, STATUS_UR,
                           $sformatf("%s to VF 1 %0d cycles after the VF Enable clear",
                                     request.name(), request.cycle - end_start));
        end
        begin
          bit [63:0] value;
          bit [2:0] one_status;
          env.mmio_read_raw(env.bar_address(1, 20'h0), 8, value, one_status);
          hep_check::equal(one_status, STATUS_UR, "VF 1 BAR read after the VF Enable clear");
        end
        restore_vf_enable();

        // The writes refused with UR left no trace
        begin
          bit [31:0] command;
          env.cfg_read(1, 12'h004, command);
          hep_check::equal(command & 32'h0000_0006, 0,
                           "VF 1 Command after writes refused while VF Enable was clear");
        end
        vf_up(1);
      end
    endtask

    int after_clear[6] = '{12, 40, 200, 1000, 3000, 6000};

    // VF Enable set again once the VFs' resets are surely over
    task restore_vf_enable();
      hep_tlp request;
      bit [2:0] status;
      bit [31:0] data;
      env.wait_cycles(4000);
      request = vf_enable_write(1);
      env.rc.send(request);
      end_status(request, status, data);
      hep_check::equal(status, STATUS_SC, "write that sets VF Enable again");
      env.model.vf_disable();
      env.wait_cycles(4000);
    endtask

    // =========================================================================
    // reset_overlap_end
    // =========================================================================

    localparam int OVERLAP_GAP     = 100;
    localparam int OVERLAP_HOLD    = 1500;
    localparam int OVERLAP_RELEASE = 4000;
    localparam int OVERLAP_TRAIN   = 8;
    localparam int OVERLAP_POLL    = 60000;

    // VF 1 with a TX descriptor read held by the host
    task overlap_setup(bit full);
      bit [63:0] base;
      if (full) begin
        bring_up(2);
        env.fault_queue_setup();
      end
      vf_up(1);
      base = env.ring_memory(1, ring_iova, 4);
      env.queue_assign(2, 1, 0);
      env.ring_setup(2, 1, base, 4, 1, 0);
      env.write_descriptor(1, base, 0, buffer_iova, 1000);
      env.responder.hold_function[1] = 1;
      env.ring_tail(2, 1, 1);
      for (int i = 0; i < 4000 && env.responder.held_count() == 0; i += 4) env.wait_cycles(4);
      hep_check::ok(env.responder.held_count() > 0, "no read of VF 1 held before the resets");
      overlap_read_cycle = 0;
      foreach (env.responder.pending[tag])
        if (env.responder.pending[tag].request.cycle > overlap_read_cycle)
          overlap_read_cycle = env.responder.pending[tag].request.cycle;
    endtask

    // Cycle of the held read, so that each run of a scenario starts at the
    // same distance from it and the end of a reset that waits for the read's
    // timeout falls in the same cycle
    longint unsigned overlap_read_cycle;
    localparam int OVERLAP_AFTER_READ = 200;

    // The held read of VF 1 is answered OVERLAP_RELEASE cycles after the PF
    // FLR, past the bound, so that a PF reset that waited for it shows
    longint unsigned overlap_released;

    task overlap_release(longint unsigned at);
      while (env.vif.cycle < at) env.wait_cycles(1);
      env.rc.completion_done.delete(1);
      env.responder.release_holds();
      while (env.responder.pending_for(1) > 0 || env.rc.queued_completions() > 0 ||
             env.rc.current != null)
        env.wait_cycles(1);
      overlap_released = env.rc.completion_done.exists(1) ? env.rc.completion_done[1] : env.vif.cycle;
    endtask

    // Case 0: VF FLR of VF 1 in W1 and PF FLR in W1 + OVERLAP_GAP, reference
    // W2 of the PF FLR, and VF 1's answers checked until after the PF's end.
    // Case 1: VF Enable cleared, set, cleared and set in W to W + 3 with VF 1's
    // read held, then the hold released, reference the last completion.
    task overlap_scenario(int overlap_case, output longint unsigned reference);
      hep_tlp writes[$];
      bit [2:0] status[$];
      bit [31:0] data[$];
      bit on_time;
      reference = 0;
      if (overlap_case == 0) begin
        hep_tlp flr;
        writes.push_back(end_cfg_write(1, 12'h048, 32'h0000_8000, 4'b0010));
        end_send_train(writes, overlap_read_cycle + OVERLAP_AFTER_READ, on_time);
        hep_check::ok(on_time, "VF FLR not placed after the held read");
        end_start = writes[0].cycle;
        while (env.vif.cycle + 1 < end_start + OVERLAP_GAP) @(negedge env.vif.clk);
        flr = end_cfg_write(0, 12'h048, 32'h0000_8000, 4'b0010);
        writes.push_back(flr);
        #1;
        env.rc.send(flr);
        while (env.rc.send_queue.size() > 0 || env.rc.current != null) env.wait_cycles(1);
        reference = flr.cycle;
        overlap_released = 0;
        fork
          overlap_release(reference + OVERLAP_RELEASE);
        join_none
        train_statuses(writes, status, data);
        foreach (status[i]) hep_check::equal(status[i], STATUS_SC, "status of an FLR write");
        $display("reset_overlap_end: VF FLR of VF 1 in cycle %0d, PF FLR in cycle %0d",
                 end_start, reference);
      end else begin
        hep_tlp train[$];
        string seen = "";
        train.push_back(vf_enable_write(0));
        train.push_back(vf_enable_write(1));
        train.push_back(vf_enable_write(0));
        train.push_back(vf_enable_write(1));
        for (int i = 0; i < 4; i++) train.push_back(end_cfg_read(1, 12'h000));
        end_send_train(train, env.vif.cycle + 4, on_time);
        hep_check::ok(on_time, "VF Enable writes and reads not in consecutive cycles");
        end_start = train[0].cycle;
        train_statuses(train, status, data);
        for (int i = 0; i < 4; i++)
          hep_check::equal(status[i], STATUS_SC, "status of a VF Enable write");
        // Each request is judged by the writes that arrived 4 or more cycles earlier
        for (int i = 4; i < 8; i++) begin
          bit [2:0] expected = (i % 2 == 0) ? STATUS_UR : STATUS_CRS;
          hep_check::equal(status[i], expected,
                           $sformatf("CfgRd0 to VF 1 in W + %0d of the VF Enable writes", i));
          seen = {seen, $sformatf(" %0d", status[i])};
        end
        $display("reset_overlap_end: VF Enable writes in cycles %0d to %0d, VF 1 read statuses in W + 4 to W + 7:%s",
                 end_start, end_start + 3, seen);
        env.wait_cycles(OVERLAP_HOLD);
        begin
          hep_tlp request = end_cfg_read(1, 12'h000);
          bit [2:0] one_status;
          bit [31:0] one_data;
          env.rc.send(request);
          end_status(request, one_status, one_data);
          hep_check::equal(one_status, STATUS_CRS, "VF 1 read while its read is held");
        end
        env.rc.completion_done.delete(1);
        env.responder.release_holds();
        while (env.responder.pending_for(1) > 0 || env.rc.queued_completions() > 0 ||
               env.rc.current != null)
          env.wait_cycles(1);
        hep_check::ok(env.rc.completion_done.exists(1), "no completion of VF 1 after the release");
        reference = env.rc.completion_done.exists(1) ? env.rc.completion_done[1] : env.vif.cycle;
      end
    endtask

    // VF 1 after the PF FLR started: in reset, then gone, never served
    bit overlap_stop;

    task overlap_vf_answers();
      bit gone = 0;
      int crs = 0;
      int ur = 0;
      while (!overlap_stop) begin
        hep_tlp request = end_cfg_read(1, 12'h000);
        bit [2:0] status;
        bit [31:0] data;
        env.rc.send(request);
        end_status(request, status, data);
        if (status == STATUS_UR) begin
          gone = 1;
          ur++;
        end else begin
          hep_check::ok(status == STATUS_CRS && !gone,
                        $sformatf("VF 1 read status %0d %0d cycles after the PF FLR, %s", status,
                                  request.cycle - end_start, gone ? "after a UR" : "before a UR"));
          crs++;
        end
      end
      hep_check::ok(gone, "VF 1 still answers after the PF FLR");
      $display("reset_overlap_end: VF 1 answered %0d reads with CRS, then %0d with UR", crs, ur);
    endtask

    // A train of reads of Command and Status of function f around cycle
    // reference + guess. Returns the first SC in cycles from the reference, or
    // a guess to try next.
    task overlap_train(int f, longint unsigned reference, int guess, output int found,
                       output bit hit);
      hep_tlp train[$];
      bit [2:0] status[$];
      bit [31:0] data[$];
      bit on_time;
      int first_sc = -1;
      int last_crs = -1;
      string seen = "";
      hit = 0;
      found = guess;
      for (int i = 0; i < OVERLAP_TRAIN; i++) train.push_back(end_cfg_read(f, 12'h004));
      end_send_train(train, reference + longint'(guess - OVERLAP_TRAIN / 2), on_time);
      foreach (train[i]) begin
        bit [2:0] one_status = STATUS_SC;
        bit [31:0] one_data = 0;
        if (train[i].cycle > 0) end_status(train[i], one_status, one_data);
        status.push_back(one_status);
        data.push_back(one_data);
      end
      if (!on_time) begin
        $display("reset_overlap_end: train missed its cycles, attempt repeated later");
        found = guess + OVERLAP_TRAIN;
        return;
      end
      foreach (status[i]) begin
        seen = {seen, $sformatf(" %0d", status[i])};
        if (status[i] == STATUS_SC && first_sc < 0) first_sc = i;
        if (status[i] == STATUS_CRS) last_crs = i;
        hep_check::ok(status[i] inside {STATUS_CRS, STATUS_SC},
                      $sformatf("function %0d read status %0d around the end of its reset", f,
                                status[i]));
      end
      hep_check::ok(first_sc < 0 || last_crs < first_sc,
                    $sformatf("CRS after SC around the end of the reset of function %0d:%s", f, seen));
      if (first_sc < 0) begin
        found = guess + OVERLAP_TRAIN;
      end else if (last_crs < 0) begin
        found = guess - OVERLAP_TRAIN;
      end else begin
        found = guess - OVERLAP_TRAIN / 2 + first_sc;
        hit = 1;
        hep_check::equal(data[first_sc], COMMAND_RESET,
                         $sformatf("Command and Status of function %0d in the first cycle after its reset", f));
      end
      $display("reset_overlap_end: reads of function %0d from %0d cycles after the reference:%s",
               f, guess - OVERLAP_TRAIN / 2, seen);
    endtask

    // Back to the state of the set-up
    task overlap_restore(int overlap_case);
      env.wait_cycles(4000);
      if (overlap_case == 0) begin
        env.model.reset_all();
        env.enumerate(2);
        env.enable_function(0);
        env.fault_queue_setup();
      end else begin
        env.model.vf_disable();
      end
      overlap_setup(0);
    endtask

    // +OVERLAP_CASE=0: PF FLR during a VF FLR. +OVERLAP_CASE=1: VF Enable
    // cleared, set and cleared again. The end is found by trains of reads and
    // compared with the end that the second reset gives.
    task reset_overlap_end();
      int overlap_case = 0;
      int f;
      int guess = -1;
      bit hit = 0;
      int attempts = 0;
      longint unsigned reference;
      longint unsigned coarse_start;
      bit after_release;
      void'($value$plusargs("OVERLAP_CASE=%d", overlap_case));
      f = (overlap_case == 0) ? 0 : 1;
      overlap_setup(1);

      // Coarse end, one read at a time, with VF 1 polled beside the PF in case 0
      overlap_scenario(overlap_case, reference);
      coarse_start = env.vif.cycle;
      overlap_stop = 0;
      if (overlap_case == 0)
        fork
          overlap_vf_answers();
        join_none
      while (guess < 0 && env.vif.cycle < coarse_start + OVERLAP_POLL) begin
        hep_tlp request = end_cfg_read(f, 12'h004);
        bit [2:0] status;
        bit [31:0] data;
        env.rc.send(request);
        end_status(request, status, data);
        if (status == STATUS_SC) guess = int'(request.cycle - reference);
        else hep_check::equal(status, STATUS_CRS, $sformatf("function %0d read during its reset", f));
      end
      env.wait_cycles(200);
      overlap_stop = 1;
      env.wait_cycles(200);
      if (!hep_check::ok(guess >= 0, $sformatf("function %0d still in reset after %0d cycles", f,
                                               OVERLAP_POLL)))
        return;
      $display("reset_overlap_end: case %0d, first SC read of function %0d %0d cycles after the reference",
               overlap_case, f, guess);
      while (overlap_case == 0 && overlap_released == 0) env.wait_cycles(1);

      // A PF reset that ended only after the held read was answered is placed
      // from that completion, whose time does not vary from run to run
      after_release = overlap_case == 0 && reference + longint'(guess) > overlap_released;
      if (after_release) begin
        $display("reset_overlap_end: the PF answered %0d cycles after the held read of VF 1 was answered",
                 reference + longint'(guess) - overlap_released);
        guess = int'(reference + longint'(guess) - overlap_released);
      end
      overlap_restore(overlap_case);

      // Trains around the end until one holds it
      while (!hit && attempts < END_ATTEMPTS) begin
        int found;
        longint unsigned start;
        overlap_scenario(overlap_case, reference);
        start = reference;
        if (after_release) begin
          while (overlap_released == 0) env.wait_cycles(1);
          reference = overlap_released;
        end
        overlap_train(f, reference, guess, found, hit);
        attempts++;
        if (hit) begin
          longint signed after = longint'(reference) + found - longint'(start);
          string event_name;
          // A PF reset waits for every read of every function in its step 3,
          // so its bound counts from the held read's completion when that
          // comes after the PF FLR
          if (overlap_case == 1) event_name = "last completion of VF 1";
          else if (after_release) event_name = "completion of the held read of VF 1";
          else event_name = "PF FLR";
          $display("measure: reset_overlap_end_case%0d %0d cycles from the %s to the first cycle served, target %0d",
                   overlap_case, found, event_name, FLR_BOUND);
          if (overlap_case == 0)
            $display("reset_overlap_end: first cycle served %0d cycles after the PF FLR", after);
          hep_check::ok(found <= FLR_BOUND + QUIESCE_BOUND,
                        $sformatf("reset of function %0d ended %0d cycles after the %s", f, found,
                                  event_name));
        end
        guess = found;
        overlap_restore(overlap_case);
      end
      hep_check::ok(hit, $sformatf("end of the reset of function %0d not placed in %0d attempts",
                                   f, attempts));
    endtask
