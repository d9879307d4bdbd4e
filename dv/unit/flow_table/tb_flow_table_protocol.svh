// =============================================================================
// tb_flow_table_protocol.svh : resets, sweep and protocol rule scenarios
// =============================================================================

  // Acknowledge bounds of a function reset. A raise that waited for the sweep
  // would take thousands of cycles, so these show that none did.
  localparam int unsigned RESET_ACK_MAX = 8;
  localparam int unsigned PF_RESET_ACK_MAX = 64;

  // Longest sweep pass under any lookup and command load, from the
  // specification, section Flow table
  localparam longint unsigned SWEEP_PASS_MAX = 49_152;

  longint unsigned sweep_run;
  longint unsigned sweep_run_max;
  int unsigned     sweep_passes;
  longint unsigned command_run;
  longint unsigned command_run_max;

  // Longest command, from its pop to the engine's return to idle
  always @(posedge clk) begin
    if (!rst_n || !dut.u_engine.cmd_active_q) begin
      command_run <= 0;
    end else begin
      command_run <= command_run + 1;
      if (command_run + 1 > command_run_max) command_run_max <= command_run + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !dut.u_engine.sweep_active_q) begin
      if (rst_n && (sweep_run != 0)) sweep_passes++;
      sweep_run <= 0;
    end else begin
      sweep_run <= sweep_run + 1;
      if (sweep_run + 1 > sweep_run_max) sweep_run_max <= sweep_run + 1;
    end
  end

  task automatic wait_sweep_done(int unsigned limit = 40_000);
    int unsigned waited;
    waited = 0;
    while (dut.u_engine.sweep_active_q || dut.u_engine.sweep_needed) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        check(1'b0, "sweep pass did not end");
        return;
      end
    end
  endtask

  // Backdoor count of occupied ways that hold an entry of an old generation
  function automatic int unsigned stale_in_table();
    int unsigned count;
    flow_entry_t entry;
    count = 0;
    for (int b = 0; b < BUCKETS; b++) begin
      for (int i = 0; i < 2 * FLOW_WAYS; i++) begin
        if (dut.u_store.occupied_q[i/FLOW_WAYS][b][i%FLOW_WAYS]) begin
          case (i)
            0: entry = dut.u_store.g_way[0].u_ram.g_flop.storage_q[b];
            1: entry = dut.u_store.g_way[1].u_ram.g_flop.storage_q[b];
            2: entry = dut.u_store.g_way[2].u_ram.g_flop.storage_q[b];
            3: entry = dut.u_store.g_way[3].u_ram.g_flop.storage_q[b];
            4: entry = dut.u_store.g_way[4].u_ram.g_flop.storage_q[b];
            5: entry = dut.u_store.g_way[5].u_ram.g_flop.storage_q[b];
            6: entry = dut.u_store.g_way[6].u_ram.g_flop.storage_q[b];
            default: entry = dut.u_store.g_way[7].u_ram.g_flop.storage_q[b];
          endcase
          if (entry.valid && (entry.gen != dut.u_engine.gen_q[entry.key.func])) count++;
        end
      end
    end
    return count;
  endfunction

  // Inserts a key of a function, placed in two chosen buckets, from the PF
  task automatic place_insert(int func, logic [10:0] bucket0, logic [10:0] bucket1,
                              output flow_key_t key, input bit tracked = 1'b1);
    void'(source.randomize());
    key      = source.key();
    key.func = 7'(func);
    check(place_key(key, bucket0, bucket1), "key placement");
    issue(PF_FUNC, FLOW_OP_INSERT, key, source.action(), tracked);
  endtask

  // ===========================================================================
  // Back-to-back resets of one function and two PF resets
  // ===========================================================================

  task automatic scenario_reset_burst();
    flow_key_t   key;
    flow_key_t   old_keys[$];
    int unsigned resets;

    lookup_percent  = 100;
    lookup_enable   = 1'b1;
    source.func_max = NUM_FUNC - 1;
    fill(CAPACITY / 2, 8);

    // 120 resets of VF 5 under a lookup offered every cycle. Every third
    // round first inserts keys of VF 5, which the reset must retire.
    resets = 0;
    for (int round = 0; round < 120; round++) begin
      if (round % 3 == 0) begin
        for (int i = 0; i < 3; i++) begin
          void'(source.randomize());
          key      = source.key();
          key.func = 7'd5;
          issue(PF_FUNC, FLOW_OP_INSERT, key, source.action());
          old_keys.push_back(key);
        end
        drain(PF_FUNC);
      end
      function_reset(5, RESET_ACK_MAX);
      resets++;
    end
    check(generation_stalls == 0, "a generation raise waited for the sweep");
    foreach (old_keys[i]) begin
      if (i % 8 == 0) probe(old_keys[i], 4);
    end

    // Commands of other functions, one at a time, keep the engine busy while
    // the pass runs
    for (int n = 0; n < 150; n++) begin
      if ((n % 3 == 2) && (model.keys.size() != 0)) begin
        key = model.keys[$urandom_range(model.keys.size()-1)];
        if (model.pending(key)) continue;
        issue(PF_FUNC, FLOW_OP_DELETE, key, source.action());
      end else begin
        void'(source.randomize());
        issue(PF_FUNC, FLOW_OP_INSERT, source.key(), source.action());
      end
      drain(PF_FUNC);
    end
    wait_sweep_done();
    check(stale_in_table() == 0, "entries of an old generation left after the sweep");

    // Two PF resets in a row, the second before the table settles
    function_reset(PF_FUNC, PF_RESET_ACK_MAX);
    function_reset(PF_FUNC, PF_RESET_ACK_MAX);
    foreach (old_keys[i]) begin
      if (i % 16 == 0) probe(old_keys[i], 4);
    end
    fill(CAPACITY / 8, 8);
    function_reset(5, RESET_ACK_MAX);
    function_reset(PF_FUNC, PF_RESET_ACK_MAX);
    function_reset(PF_FUNC, PF_RESET_ACK_MAX);
    repeat (200) @(negedge clk);
    lookups_settle();

    $display("%0d resets of VF 5, %0d sweep passes, longest %0d cycles, longest command %0d cycles",
             resets, sweep_passes, sweep_run_max, command_run_max);
    check(sweep_passes > 0, "no sweep pass measured");
    check(sweep_run_max <= SWEEP_PASS_MAX, $sformatf(
          "sweep pass of %0d cycles, bound %0d", sweep_run_max, SWEEP_PASS_MAX));
  endtask

  // ===========================================================================
  // Sweep and a command on one bucket (rule F4)
  // ===========================================================================

  // A reset leaves a bucket pair full of stale entries whose sub-table 0 keys
  // have a free alternate. Inserts into the pair are sent at many points of
  // the sweep, so that some land while the sweep holds a read of the pair.
  // Each new key must stay present throughout.
  task automatic scenario_sweep_split();
    flow_key_t   key;
    flow_key_t   new_keys[$];
    logic [10:0] pair;
    logic [10:0] exit;

    lookup_percent  = 60;
    lookup_enable   = 1'b1;
    source.func_max = NUM_FUNC - 1;
    full_needs_load = 1'b0;

    for (int attempt = 0; attempt < 12; attempt++) begin
      pair = 11'(8 + attempt * 3);
      exit = 11'h400 + 11'(attempt);
      for (int i = 0; i < FLOW_WAYS; i++) place_insert(7, pair, exit, key);
      for (int i = 0; i < FLOW_WAYS; i++) place_insert(7, pair, pair, key);
      drain(PF_FUNC);
      function_reset(7, RESET_ACK_MAX);
      // Wait for the sweep to come near the pair, then insert into it
      while (dut.u_engine.sweep_active_q &&
             (dut.u_engine.sweep_bucket_q + 11'(attempt % 4) < pair)) begin
        @(negedge clk);
      end
      place_insert(PF_FUNC, pair, pair, key);
      new_keys.push_back(key);
      drain(PF_FUNC);
      probe(key, 30);
      wait_sweep_done();
      probe(key, 10);
    end
    foreach (new_keys[i]) probe(new_keys[i], 6);
    check(stale_in_table() == 0, "entries of an old generation left after the sweep");
    lookups_settle();
  endtask

  // ===========================================================================
  // Generation of a new entry (rule F5)
  // ===========================================================================

  // An insert of VF 8 needs a three-move chain, and VF 8 is reset while the
  // command runs. Its entry carries the stamp of the command, so the new
  // owner of VF 8 never sees it, and the command gives no result.
  task automatic scenario_gen_at_write();
    flow_key_t    key;
    flow_key_t    victim;
    bit           got;
    flow_result_e result;
    logic [10:0] p, q, q2, r, t;

    lookup_percent  = 50;
    lookup_enable   = 1'b1;
    source.func_max = 0;
    full_needs_load = 1'b0;

    for (int attempt = 0; attempt < 4; attempt++) begin
      p  = 11'h511 + 11'(attempt * 16);
      q  = 11'h622 + 11'(attempt * 16);
      q2 = 11'h733 + 11'(attempt * 16);
      r  = 11'h044 + 11'(attempt * 16);
      t  = 11'h155 + 11'(attempt * 16);
      insert_at(p, q2, key);
      for (int i = 0; i < 7; i++) insert_at(p, q, key);
      for (int i = 0; i < 4; i++) insert_at(r, t, key);
      for (int i = 0; i < 4; i++) insert_at(r, q2, key);

      // VF 8 names itself. Its command is not tracked, because the reset
      // retires whatever it writes.
      void'(source.randomize());
      victim      = source.key();
      victim.func = 7'd8;
      check(place_key(victim, p, q), "key placement");
      issue(8, FLOW_OP_INSERT, victim, source.action(), 1'b0);
      while (!(dut.u_engine.cmd_active_q && (dut.u_engine.cmd_q.key == victim) &&
               (dut.u_engine.phase_q != 3'd0))) begin
        @(negedge clk);
      end
      repeat (attempt * 7) @(negedge clk);
      check(dut.u_engine.cmd_active_q, "command ended before the reset");
      function_reset(8, RESET_ACK_MAX);
      outstanding[8].delete();
      repeat (400) @(negedge clk);
      collect(8, got, result);
      check(!got, "result of a command whose function was reset while it ran");
      probe(victim, 20);
    end
    lookups_settle();
  endtask

  // ===========================================================================
  // Stale entries in a move, and stale entries as occupied (rules F6, F7)
  // ===========================================================================

  task automatic scenario_stale_move();
    flow_key_t    key;
    flow_key_t    closed_key;
    logic [10:0] p, q, r, s;
    int unsigned  full_before;
    int unsigned  inserted_before;

    lookup_percent  = 100;
    lookup_enable   = 1'b1;
    source.func_max = 0;
    full_needs_load = 1'b0;

    for (int attempt = 0; attempt < 4; attempt++) begin
      p = 11'h7F0 - 11'(attempt * 2);
      q = 11'h7E0 - 11'(attempt * 2);
      r = 11'h001 + 11'(attempt);
      s = 11'h7C0 - 11'(attempt * 2);

      // Bucket p of sub-table 0 holds keys of VF 7 whose alternate is the
      // early bucket r, and bucket q of sub-table 1 behind them holds more.
      // The pair (s, s) is closed: all its keys have both buckets in it.
      for (int i = 0; i < FLOW_WAYS; i++) place_insert(7, p, r, key);
      for (int i = 0; i < FLOW_WAYS; i++) place_insert(7, p, q, key);
      for (int i = 0; i < 2 * FLOW_WAYS; i++) place_insert(7, s, s, key);
      drain(PF_FUNC);
      function_reset(7, RESET_ACK_MAX);

      // Stale entries count as occupied until swept, so the closed pair is
      // full, before the sweep reaches it
      full_before = result_counts[FLOW_RES_FULL];
      place_insert(PF_FUNC, s, s, closed_key, 1'b0);
      drain(PF_FUNC);
      check(result_counts[FLOW_RES_FULL] == full_before + 1,
            "insert into a pair of stale entries not refused before the sweep");
      check(dut.u_engine.sweep_active_q && (dut.u_engine.sweep_bucket_q < s),
            "sweep passed the closed pair too early for the check");

      // Once the sweep has passed r, an insert into (p, q) moves a stale
      // entry of p towards r. The move must drop it rather than copy it
      // behind the sweep.
      while (dut.u_engine.sweep_active_q && (dut.u_engine.sweep_bucket_q <= r)) @(negedge clk);
      place_insert(PF_FUNC, p, q, key);
      drain(PF_FUNC);
      probe(key, 20);
      wait_sweep_done();
      check(stale_in_table() == 0, $sformatf(
            "attempt %0d: stale entries survived the sweep pass", attempt));

      // Swept, the closed pair takes a key again
      inserted_before = result_counts[FLOW_RES_INSERTED];
      issue(PF_FUNC, FLOW_OP_INSERT, closed_key, source.action());
      drain(PF_FUNC);
      check(result_counts[FLOW_RES_INSERTED] == inserted_before + 1,
            "insert into a swept pair refused");
      probe(closed_key, 10);
    end
    lookups_settle();
  endtask
