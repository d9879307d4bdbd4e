// =============================================================================
// tb_dma_tx_probe.sv : TX DMA bench with fault probes on function state
// =============================================================================

module tb_dma_tx_probe;

  import hep_pkg::*;
  import hep_dma_tx_pkg::*;

  localparam int unsigned PROBE_FUNC = 2;
  localparam int unsigned BME_GRACE = 16;
  localparam int unsigned BME_CLEAR_CYCLES = 3000;
  localparam int unsigned RACE_ROUNDS = 400;
  localparam int unsigned RACE_GAP = 600;

  // The bench is named dut so that the random start state of the simulator
  // reaches the design under test, which is then dut.dut
  tb_dma_tx dut ();

  bit              bme_test;
  bit              ack_test;
  bit              count_test;
  bit              park_test;
  bit              race_test;
  bit              withdraw_test;
  int unsigned     park_passed;
  int unsigned     violations;
  string           first_violation;
  longint unsigned bme_cleared_at;
  bit              bme_clear_active;
  int unsigned     bme_reads;
  int unsigned     bme_grants;
  longint unsigned bme_last_read;

  initial begin
    bme_test         = $test$plusargs("probe_bme");
    ack_test         = $test$plusargs("probe_ack");
    count_test       = $test$plusargs("probe_count");
    park_test        = $test$plusargs("probe_park");
    race_test        = $test$plusargs("probe_race");
    withdraw_test    = $test$plusargs("probe_withdraw");
    park_passed      = 0;
    violations       = 0;
    first_violation  = "";
    bme_clear_active = 1'b0;
    bme_reads        = 0;
    bme_grants       = 0;
    bme_last_read    = 0;
  end

  function automatic void violation(string message);
    if (violations == 0) first_violation = message;
    violations++;
    $display("probe: cycle %0d: %s", dut.cycle, message);
  endfunction

  // ===========================================================================
  // Frames of the probed function taken out of the bench's expectations
  // ===========================================================================

  // Same bookkeeping as the bench's own quiesce. Each open frame of the
  // function may then end sent or refused, counted once either way.
  task automatic release_expectations(int unsigned func);
    dut.quiesce_active = 1'b1;
    foreach (dut.all_frames[i]) begin
      if (dut.all_frames[i].func == func && !dut.all_frames[i].done_seen &&
          !dut.all_frames[i].may_abort) begin
        if (dut.all_frames[i].expect_status == DESC_ST_OK) begin
          dut.expected_counts[func][CNT_TX_SENT]--;
        end else begin
          dut.expected_counts[func][CNT_TX_ERROR]--;
        end
        dut.all_frames[i].may_abort = 1'b1;
        dut.flex_counts[func]++;
      end
    end
  endtask

  // ===========================================================================
  // Bus Master Enable cleared with frames in contexts
  // ===========================================================================

  // A function without Bus Master Enable issues no request. Reads already
  // granted may still leave within a short grace, any later one is a fault.
  initial begin
    if (bme_test) begin
      wait (dut.configured && dut.descs_made > dut.desc_target / 3);
      @(negedge dut.clk);
      release_expectations(PROBE_FUNC);
      dut.cfg_func_ctrl.bus_master[PROBE_FUNC] = 1'b0;
      bme_cleared_at   = dut.cycle;
      bme_clear_active = 1'b1;
      $display("probe: Bus Master Enable of function %0d cleared in cycle %0d", PROBE_FUNC,
               bme_cleared_at);
      repeat (BME_CLEAR_CYCLES) @(negedge dut.clk);
      bme_clear_active = 1'b0;
      dut.cfg_func_ctrl.bus_master[PROBE_FUNC] = 1'b1;
      $display("probe: %0d tags granted and %0d reads of function %0d left from %0d cycles after the clear, the last in cycle %0d",
               bme_grants, bme_reads, PROBE_FUNC, BME_GRACE, bme_last_read);
      repeat (4) @(negedge dut.clk);
      dut.quiesce_active = 1'b0;
    end
  end

  always @(posedge dut.clk) begin
    if (bme_clear_active && dut.alloc_valid && dut.alloc_ready &&
        dut.alloc.func == FUNC_W'(PROBE_FUNC) && dut.cycle > bme_cleared_at + BME_GRACE) begin
      bme_grants++;
    end
    if (bme_clear_active && dut.eg_req_valid && dut.eg_req_ready &&
        dut.eg_req.func == FUNC_W'(PROBE_FUNC) && dut.cycle > bme_cleared_at + BME_GRACE) begin
      bme_reads++;
      bme_last_read = dut.cycle;
      if (bme_reads == 1) begin
        violation($sformatf("read of function %0d at %h, %0d cycles after its Bus Master Enable cleared",
                            PROBE_FUNC, dut.eg_req.addr, dut.cycle - bme_cleared_at));
      end
    end
  end

  // ===========================================================================
  // Quiesce acknowledge beside a descriptor on its way in
  // ===========================================================================

  // The function's quiesce starts while its first descriptor is offered and
  // it holds nothing yet. Once raised under the request, the acknowledge
  // must stay up until the request falls.
  bit              ack_seen;
  bit              ack_probe_active;
  longint unsigned ack_rose_at;

  initial begin
    ack_seen         = 1'b0;
    ack_probe_active = 1'b0;
    if (ack_test) begin
      int unsigned waited;
      wait (dut.configured);
      forever begin
        @(negedge dut.clk);
        if (dut.desc_valid && dut.desc.func == FUNC_W'(PROBE_FUNC) &&
            dut.dut.u_hold.held_q[PROBE_FUNC] == '0 && !dut.dut.func_waiting[PROBE_FUNC]) begin
          break;
        end
      end
      release_expectations(PROBE_FUNC);
      dut.cfg_func_ctrl.quiesce_req[PROBE_FUNC] = 1'b1;
      ack_probe_active = 1'b1;
      $display("probe: quiesce of function %0d in cycle %0d with its descriptor %0d offered",
               PROBE_FUNC, dut.cycle, dut.desc.index);
      waited = 0;
      while (waited < 64 || !dut.quiesce_ack[PROBE_FUNC]) begin
        @(negedge dut.clk);
        waited++;
      end
      dut.cfg_func_ctrl.quiesced[PROBE_FUNC] = 1'b1;
      repeat (64) @(negedge dut.clk);
      dut.cfg_func_ctrl.reset_req[PROBE_FUNC] = 1'b1;
      while (!dut.reset_ack[PROBE_FUNC]) @(negedge dut.clk);
      ack_probe_active = 1'b0;
      dut.cfg_func_ctrl.quiesce_req[PROBE_FUNC] = 1'b0;
      dut.cfg_func_ctrl.quiesced[PROBE_FUNC]    = 1'b0;
      dut.cfg_func_ctrl.reset_req[PROBE_FUNC]   = 1'b0;
      repeat (4) @(negedge dut.clk);
      dut.quiesce_active = 1'b0;
    end
  end

  always @(posedge dut.clk) begin
    if (ack_probe_active) begin
      if (dut.quiesce_ack[PROBE_FUNC]) begin
        if (!ack_seen) ack_rose_at <= dut.cycle;
        ack_seen <= 1'b1;
      end else if (ack_seen) begin
        violation($sformatf("quiesce acknowledge of function %0d, raised in cycle %0d, fell under its request",
                            PROBE_FUNC, ack_rose_at));
        ack_seen <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outcome of a failed frame dropped by the quiesce
  // ===========================================================================

  // A frame dropped because its function quiesces is not counted, whether or
  // not its reads failed. Both places that drop such frames are watched at
  // the outcome they report, since the record's own count flag still holds
  // what a send would count.
  int unsigned           count_drops;
  logic [TX_PORTS-1:0]   quiesce_pick_q;

  initial count_drops = 0;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_count
    always @(posedge dut.clk) begin
      if (count_test && dut.rst_n) begin
        if (dut.dut.g_port[q].u_port.drop_take &&
            dut.dut.g_port[q].u_port.drop_rec.status != DESC_ST_OK) begin
          count_drops++;
        end
        if (dut.dut.g_port[q].u_port.u_drop.finish_valid &&
            dut.dut.g_port[q].u_port.u_drop.finish_rec.count) begin
          violation($sformatf("port %0d drops frame ring %0d index %0d of function %0d with status %0d, counted",
                              q, dut.dut.g_port[q].u_port.u_drop.finish_rec.ring,
                              dut.dut.g_port[q].u_port.u_drop.finish_rec.index,
                              dut.dut.g_port[q].u_port.u_drop.finish_rec.func,
                              dut.dut.g_port[q].u_port.u_drop.finish_rec.status));
        end

        // A failed frame of a quiescing function taken in its turn
        if (dut.dut.g_port[q].u_port.pick_take) begin
          quiesce_pick_q[q] <= dut.dut.func_quiesce[dut.dut.g_port[q].u_port.pick_rec.func] &&
                               dut.dut.g_port[q].u_port.pick_rec.status != DESC_ST_OK;
          if (dut.dut.func_quiesce[dut.dut.g_port[q].u_port.pick_rec.func] &&
              dut.dut.g_port[q].u_port.pick_rec.status != DESC_ST_OK) begin
            count_drops++;
          end
        end
        if (quiesce_pick_q[q] && dut.dut.g_port[q].u_port.u_send.finish_push &&
            dut.dut.g_port[q].u_port.u_send.finish_push_rec.count) begin
          violation($sformatf("port %0d drops frame ring %0d index %0d of quiescing function %0d in its turn with status %0d, counted",
                              q, dut.dut.g_port[q].u_port.u_send.finish_push_rec.ring,
                              dut.dut.g_port[q].u_port.u_send.finish_push_rec.index,
                              dut.dut.g_port[q].u_port.u_send.finish_push_rec.func,
                              dut.dut.g_port[q].u_port.u_send.finish_push_rec.status));
        end
      end else begin
        quiesce_pick_q[q] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Parked head passed by the port queue
  // ===========================================================================

  // A parked head whose ring is below its cap goes ahead of the port queue's
  // head. One that waits only for chunks must not be passed by a frame of
  // the port queue, or frames of other rings can keep it waiting.
  for (genvar q = 0; q < TX_PORTS; q++) begin : g_park
    always @(posedge dut.clk) begin
      if (park_test && dut.rst_n && dut.dut.u_admit.alloc_valid &&
          dut.dut.u_admit.pick_port == 1'(q) && !dut.dut.u_admit.park_wait[q] &&
          dut.dut.u_admit.park_valid[q] && !dut.dut.u_admit.park_refuse[q] &&
          !dut.dut.u_admit.park_fresh[q] && dut.dut.u_admit.ring_fit_q[q][1]) begin
        park_passed++;
        if (park_passed == 1) begin
          violation($sformatf("port %0d admits ring %0d from its queue while parked ring %0d, below its cap, waits for %0d chunks with %0d free",
                              q, dut.dut.u_admit.main_head[q].desc.ring,
                              dut.dut.u_admit.park_head[q].desc.ring,
                              dut.dut.u_admit.park_head[q].chunks, dut.dut.free_count[q]));
        end
      end
    end
  end

  final begin
    if (park_test) $display("probe: %0d admissions passed a parked head below its cap", park_passed);
    if (count_test) $display("probe: %0d failed frames of a quiescing function dropped", count_drops);
  end

  // ===========================================================================
  // Quiesce drop of a frame loaded for sending
  // ===========================================================================

  // The function is quiesced and reset again and again while its frames pass
  // through the ports, until the drop scan takes a frame in the cycle that
  // frame is loaded as a port's next frame. The sender must not take a
  // record that has left. The gap between rounds steps through 23 values,
  // because with a fixed gap the rounds can keep one phase against the
  // traffic and never meet a load.
  int unsigned race_seen;
  int unsigned race_rounds;

  initial begin
    race_seen   = 0;
    race_rounds = 0;
    if (race_test) begin
      wait (dut.configured);
      while (race_seen == 0 && race_rounds < RACE_ROUNDS &&
             dut.descs_made + 200 < dut.desc_target) begin
        repeat (RACE_GAP + 13 * (race_rounds % 23)) @(negedge dut.clk);
        dut.quiesce_function(PROBE_FUNC);
        race_rounds++;
      end
      $display("probe: %0d quiesce rounds, %0d drops in the cycle of a load", race_rounds,
               race_seen);
    end
  end

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_race
    always @(posedge dut.clk) begin
      if (race_test && dut.rst_n) begin
        if (dut.dut.g_port[q].u_port.u_frames.drop_take &&
            dut.dut.g_port[q].u_port.u_frames.next_load &&
            dut.dut.g_port[q].u_port.u_frames.grant_onehot[dut.dut.g_port[q].u_port.u_frames.scan_q]) begin
          race_seen++;
          $display("probe: cycle %0d: port %0d drops record %0d as it loads for sending", dut.cycle,
                   q, dut.dut.g_port[q].u_port.u_frames.scan_q);
        end
        if (dut.dut.g_port[q].u_port.u_frames.pick_take &&
            (!dut.dut.g_port[q].u_port.u_frames.rec_valid_q[dut.dut.g_port[q].u_port.u_frames.next_index_q] ||
             dut.dut.g_port[q].u_port.u_frames.take_valid_q &&
             dut.dut.g_port[q].u_port.u_frames.take_record_q == dut.dut.g_port[q].u_port.u_frames.pick_record)) begin
          violation($sformatf("port %0d sends record %0d, which has left",
                              q, dut.dut.g_port[q].u_port.u_frames.next_index_q));
        end
      end
    end
  end

  // ===========================================================================
  // Read withdrawn after a Bus Master Enable clear
  // ===========================================================================

  // Bus Master Enable clears while a tag request of the function is shown and
  // a frame of it has reads in flight. The read of that request is withdrawn
  // by egress, and its frame must end as a failed frame with status 2. A
  // genuine read error of a function with Bus Master Enable set still ends
  // with status 3.
  longint unsigned withdraw_cleared_at;
  int unsigned     withdraw_in_flight;
  int unsigned     genuine_errors;

  initial begin
    withdraw_cleared_at = 0;
    withdraw_in_flight  = 0;
    genuine_errors      = 0;
    if (withdraw_test) begin
      wait (dut.configured && dut.descs_made > dut.desc_target / 3);
      forever begin
        @(negedge dut.clk);
        withdraw_in_flight = 0;
        foreach (dut.all_frames[i]) begin
          if (dut.all_frames[i].func == PROBE_FUNC && dut.all_frames[i].reads_open != 0) begin
            withdraw_in_flight++;
          end
        end
        if ((dut.alloc_valid && dut.alloc.func == FUNC_W'(PROBE_FUNC) && withdraw_in_flight != 0) ||
            dut.descs_made + 20 >= dut.desc_target) begin
          break;
        end
      end
      release_expectations(PROBE_FUNC);
      dut.cfg_func_ctrl.bus_master[PROBE_FUNC] = 1'b0;
      withdraw_cleared_at = dut.cycle;
      $display("probe: Bus Master Enable of function %0d cleared in cycle %0d, %0d of its frames with reads in flight",
               PROBE_FUNC, withdraw_cleared_at, withdraw_in_flight);
      repeat (BME_CLEAR_CYCLES) @(negedge dut.clk);
      dut.cfg_func_ctrl.bus_master[PROBE_FUNC] = 1'b1;
      repeat (4) @(negedge dut.clk);
      dut.quiesce_active = 1'b0;
    end
  end

  final begin
    if (withdraw_test) begin
      foreach (dut.all_frames[i]) begin
        if (dut.all_frames[i].withdrawn) begin
          $display("probe: frame %0d of function %0d had a read withdrawn, done %0d with status %0d",
                   dut.all_frames[i].id, dut.all_frames[i].func, dut.all_frames[i].done_seen,
                   dut.all_frames[i].done_status);
          if (!dut.all_frames[i].done_seen || dut.all_frames[i].done_status != DESC_ST_XLATE) begin
            violation($sformatf("frame %0d with a withdrawn read ends with status %0d, not 2",
                                dut.all_frames[i].id, dut.all_frames[i].done_status));
          end
        end
        if (!dut.all_frames[i].may_abort && dut.all_frames[i].error_offset >= 0 &&
            dut.all_frames[i].fault_lookup < 0 && !dut.all_frames[i].bad_length &&
            dut.all_frames[i].done_seen) begin
          genuine_errors++;
          if (dut.all_frames[i].done_status != DESC_ST_READ_ERROR) begin
            violation($sformatf("frame %0d with a read error ends with status %0d, not 3",
                                dut.all_frames[i].id, dut.all_frames[i].done_status));
          end
        end
      end
      $display("probe: %0d reads withdrawn, %0d frames with a read error under Bus Master Enable",
               dut.withdrawn_reads, genuine_errors);
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // The bench prints its own verdict first. A probe fault fails the run.
  final begin
    if (withdraw_test && (withdraw_cleared_at == 0 || withdraw_in_flight == 0)) begin
      $display("TEST FAILED (probe: Bus Master Enable never cleared with reads in flight)");
    end else if (withdraw_test && dut.withdrawn_reads == 0) begin
      $display("TEST FAILED (probe: no read withdrawn)");
    end else if (withdraw_test && genuine_errors == 0) begin
      $display("TEST FAILED (probe: no read error under Bus Master Enable)");
    end else if (bme_test && bme_cleared_at == 0) begin
      $display("TEST FAILED (probe: Bus Master Enable was never cleared)");
    end else if (ack_test && !ack_seen && violations == 0) begin
      $display("TEST FAILED (probe: no quiesce acknowledge seen)");
    end else if (count_test && count_drops == 0 && violations == 0) begin
      $display("TEST FAILED (probe: no failed frame of a quiescing function was dropped)");
    end else if (race_test && race_seen == 0 && violations == 0) begin
      $display("TEST FAILED (probe: no drop met a load in %0d quiesce rounds)", race_rounds);
    end else if (violations != 0) begin
      $display("TEST FAILED (probe: %0d faults, first: %s)", violations, first_violation);
    end else begin
      $display("probe: no fault seen");
    end
  end

endmodule
