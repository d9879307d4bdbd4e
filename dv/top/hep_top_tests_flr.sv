// =============================================================================
// hep_top_tests_flr.sv : VF FLR with host frames queued on a busy port
// =============================================================================

    // Test bounds, not design limits
    localparam int TXQ_FRAMES      = 8;
    localparam int TXQ_LENGTH      = 1500;
    localparam int TXQ_READ_WAIT   = 6000;
    localparam int TXQ_BUSY_AFTER  = 12000;
    localparam int TXQ_RATE_WINDOW = 3000;

    task run_flr(string name, output bit known);
      known = 1;
      case (name)
        "vf_flr_tx_held":       vf_flr_tx(0);
        "vf_flr_tx_forwarding": vf_flr_tx(1);
        default:                known = 0;
      endcase
    endtask

    // =========================================================================
    // Shared steps
    // =========================================================================

    // The driver's TX payload starts with its sequence number
    function longint unsigned txq_sequence(hep_frame frame);
      longint unsigned value = 0;
      for (int i = 0; i < 8 && i < frame.bytes.size(); i++) value[8*i +: 8] = frame.bytes[i];
      return value;
    endfunction

    function int txq_forwarded(longint unsigned from, longint unsigned to);
      int count = 0;
      foreach (env.mac_tx[0].received[i])
        if (env.mac_tx[0].received[i].length() < 128 &&
            env.mac_tx[0].received[i].done_cycle >= from && env.mac_tx[0].received[i].done_cycle < to)
          count++;
      return count;
    endfunction

    // Port 0's host frames: those of VF 1 whole and in ring order, and with
    // the FLR none of VF 2 started after it. Returns the end of VF 1's last.
    function longint unsigned txq_check_order(longint unsigned kept_first,
                                              longint unsigned reset_first, bit with_flr,
                                              longint unsigned flr_at);
      longint signed previous = -1;
      longint unsigned kept_last = 0;
      int kept = 0;
      foreach (env.mac_tx[0].received[i]) begin
        hep_frame frame = env.mac_tx[0].received[i];
        longint unsigned number;
        if (frame.length() < 128) continue;
        number = txq_sequence(frame);
        if (number >= reset_first && number < reset_first + TXQ_FRAMES) begin
          if (with_flr)
            hep_check::ok(frame.sof_cycle < flr_at,
                          $sformatf("frame %0d of the reset VF started on port 0 at cycle %0d, after its FLR at %0d",
                                    number - reset_first, frame.sof_cycle, flr_at));
          continue;
        end
        if (!hep_check::ok(number >= kept_first && number < kept_first + TXQ_FRAMES,
                           $sformatf("port 0 sent a host frame with sequence number %0d", number)))
          continue;
        hep_check::ok(longint'(number) > previous,
                      $sformatf("frame %0d of VF 1 sent after frame %0d", number - kept_first,
                                previous - longint'(kept_first)));
        previous = longint'(number);
        kept_last = frame.done_cycle;
        kept++;
      end
      hep_check::equal(kept, TXQ_FRAMES, "frames of VF 1 sent on port 0");
      return kept_last;
    endfunction

    // =========================================================================
    // vf_flr_tx_held and vf_flr_tx_forwarding
    // =========================================================================

    // VF 1's frames wait on port 0 and VF 2's frames sit behind them, while
    // port 0's MAC holds off (forwarding 0) or port 1 forwards 64-byte frames
    // into port 0 at line rate (forwarding 1). With with_flr, VF 2 is reset
    // and its reset must end within the bound after its last read. Returns
    // the cycles from the port's release to the end of VF 1's last frame, and
    // the forwarded frames in the window after the FLR's cycle.
    task txq_phase(bit forwarding, bit with_flr, output longint kept_done,
                   output int forwarded_after);
      string name = forwarding ? "vf_flr_tx_forwarding" : "vf_flr_tx_held";
      int forward_vlans[$] = '{300};
      hep_frame forwarded[$];
      hep_driven_ring kept;
      hep_driven_ring reset;
      longint unsigned drops[NUM_COUNTERS];
      longint unsigned kept_first;
      longint unsigned reset_first;
      longint unsigned flr_at;
      longint unsigned step3_end;
      longint unsigned free_at;

      stimulus_state = 64'h0F1E_2D3C_4B5A_6978;
      model_lost = 0;
      fed.delete();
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
        env.mac_tx[p].ready_percent = 100;
        env.mac_tx[p].line_rate = 1;
        env.mac_tx[p].gap_bytes = 20;
      end

      bring_up(4);
      env.fault_queue_setup();
      vf_up(1);
      vf_up(2);
      driver = new(env);
      driver.tx_length_min = TXQ_LENGTH;
      driver.tx_length_max = TXQ_LENGTH;
      driver.refill = 0;
      load_ring(1, 0, 1, 4, TXQ_FRAMES, TXQ_LENGTH, 2048, 0, kept);
      load_ring(2, 0, 1, 4, TXQ_FRAMES, TXQ_LENGTH, 2048, 0, reset);
      env.wait_cycles(2000);

      // Port 0 busy before any host frame is posted. When forwarding, port 0
      // drains no faster than port 1 forwards, so that once a host frame has
      // gone the forwarded frames waiting take every turn.
      feed_stop = 0;
      if (forwarding) begin
        env.mac_tx[0].gap_bytes = 24;
        forward_vf(3);
        env.mac_rx[1].pace = MAC_PACE_LINE_RATE;
        fork
          feed(1, 1000000, 60, 60, forward_vlans, forwarded);
        join_none
        env.wait_cycles(1000);
      end else begin
        env.mac_tx[0].ready_percent = 0;
      end

      // VF 1's frames first, so that one of them heads the port, then VF 2's
      fork
        driver.run();
      join_none
      kept_first = driver.tx_sequence;
      driver.fill(kept);
      env.wait_cycles(TXQ_READ_WAIT / 2);
      reset_first = driver.tx_sequence;
      driver.fill(reset);
      env.wait_cycles(TXQ_READ_WAIT);
      hep_check::ok(env.responder.pending_for(2) == 0, "reads of VF 2 outstanding before its FLR");
      $display("%s: %s FLR, before it port 0 sent %0d host frames of VF 1 and %0d forwarded frames",
               name, with_flr ? "with" : "without", kept.written_back, forwarded.size());

      // FLR of VF 2 with its frames whole in port 0's buffer
      flr_at = env.vif.cycle;
      if (with_flr) begin
        driver.collect(reset);
        reset.halted = 1;
        env.vf_flr(2);
        flr_at = env.vif.cycle;
        env.monitor.silent_from[2] = flr_at + QUIESCE_BOUND;
        env.model.abort_used(env.model.tx_ring[reset.pair], 2);
        step3_end = env.rc.completion_done.exists(2) && env.rc.completion_done[2] > flr_at ?
                    env.rc.completion_done[2] : flr_at;
        $display("%s: FLR of VF 2 at cycle %0d, its last read completed at cycle %0d",
                 name, flr_at, env.rc.completion_done.exists(2) ? env.rc.completion_done[2] : 0);
      end

      // The port stays busy well past the bound while the reset is polled
      free_at = flr_at + TXQ_BUSY_AFTER;
      fork
        begin
          while (env.vif.cycle < free_at) env.wait_cycles(1);
          feed_stop = 1;
          env.mac_tx[0].ready_percent = 100;
        end
      join_none
      if (with_flr) flr_wait(2, step3_end, name);
      while (env.vif.cycle < free_at) env.wait_cycles(16);
      forwarded_after = txq_forwarded(flr_at, flr_at + TXQ_RATE_WINDOW);

      // VF 1 sends once the port is free, VF 2 is back at its reset state
      load_drain(200000);
      load_checks(3, drops);
      kept_done = longint'(txq_check_order(kept_first, reset_first, with_flr, flr_at)) -
                  longint'(free_at);
      if (with_flr) expect_ring_reset(reset.pair, 1, "TX ring of VF 2 after its FLR");
      expect_register(0, 20'h20000 + 20'(64 * kept.pair) + 20'h30, kept.tail, 64'hFFF,
                      "TX HEAD of VF 1");
      expect_register(0, 20'h24000 + 20'(8 * kept.pair), 64'h1_0001, 64'h1_07FF, "QMAP of VF 1");
      hep_check::equal(kept.written_back, TXQ_FRAMES, "writebacks of VF 1");
      hep_check::equal(kept.frames_ok, TXQ_FRAMES, "writebacks of VF 1 with status OK");
      hep_check::equal(model_lost, 0, "forwarded frames the model drops");
      $display("%s: %s FLR, VF 1's last frame ended %0d cycles after the port was free, %0d forwarded frames in the %0d cycles from the FLR's cycle; drops by reason:%s",
               name, with_flr ? "with" : "without", kept_done, forwarded_after, TXQ_RATE_WINDOW,
               drop_text(drops));
      feed_stop = 1;
      driver.stopped = 1;
      env.wait_cycles(100);
    endtask

    // The run with the FLR against the same run without it. VF 1 must finish
    // and the forwarding VF must forward within 1 % of the run without it.
    task vf_flr_tx(bit forwarding);
      string name = forwarding ? "vf_flr_tx_forwarding" : "vf_flr_tx_held";
      longint kept_flr;
      longint kept_plain;
      int forwarded_flr;
      int forwarded_plain;
      txq_phase(forwarding, 1, kept_flr, forwarded_flr);
      txq_phase(forwarding, 0, kept_plain, forwarded_plain);
      $display("%s: VF 1's frames done %0d cycles after the port's release with the FLR and %0d without",
               name, kept_flr, kept_plain);
      hep_check::ok(real'(kept_flr) <= 1.01 * real'(kept_plain),
                    "VF 1's frames sent more than 1 % later with the FLR than without it");
      if (forwarding) begin
        $display("%s: %0d forwarded frames in the %0d cycles from the FLR and %0d without it",
                 name, forwarded_flr, TXQ_RATE_WINDOW, forwarded_plain);
        hep_check::ok(forwarded_flr * 100 >= forwarded_plain * 99,
                      "forwarding on port 0 more than 1 % slower with the FLR than without it");
      end
    endtask
