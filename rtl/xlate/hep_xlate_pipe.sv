// =============================================================================
// hep_xlate_pipe.sv : IOTLB lookup pipeline, pins and generations
// =============================================================================

module hep_xlate_pipe
  import hep_pkg::*;
  import hep_xlate_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input func_ctrl_t cfg_func_ctrl,
  input logic [NUM_FUNC-1:0] cfg_pipe_open,
  input logic [NUM_FUNC-1:0] regs_pipe_enable,
  input logic [NUM_FUNC-1:0][XL_LEVEL_W-1:0] regs_pipe_levels,
  input logic client_xlate_req_valid[NUM_XL_CLIENTS],
  input xlate_req_t client_xlate_req[NUM_XL_CLIENTS],
  output logic xlate_client_req_ready[NUM_XL_CLIENTS],
  output logic xlate_client_rsp_valid[NUM_XL_CLIENTS],
  output xlate_rsp_t xlate_client_rsp[NUM_XL_CLIENTS],
  input logic client_xlate_release_valid[NUM_XL_CLIENTS],
  input pin_release_t client_xlate_release[NUM_XL_CLIENTS],
  output logic xlate_irq_fault_valid,
  output fault_rec_t xlate_irq_fault,
  input logic irq_xlate_fault_ready,
  input logic walk_pipe_fill_valid,
  input fill_t walk_pipe_fill,
  output logic pipe_walk_fill_ready,
  input logic walk_pipe_replay_valid,
  input replay_t walk_pipe_replay,
  output logic pipe_walk_replay_ready,
  input logic [XL_WAITER_CNT_W-1:0] walk_pipe_waiters_free,
  input logic [XL_WALKERS-1:0] walk_pipe_drop,
  input logic [XL_WALKERS-1:0] walk_pipe_stale,
  output logic pipe_walk_miss_valid_s3,
  output replay_t pipe_walk_miss_s3,
  output logic pipe_walk_fill_done_s2,
  output logic [XL_WALKER_W-1:0] pipe_walk_fill_walker_s2,
  output logic pipe_walk_kill_valid_s2,
  output kill_t pipe_walk_kill_s2,
  input logic inval_pipe_valid,
  input inval_t inval_pipe_cmd,
  output logic pipe_inval_ready,
  output logic pipe_inval_done_s2,
  output logic [XL_CMD_W-1:0] pipe_inval_cmd_s2,
  output logic [XL_PIN_SLOTS-1:0] pipe_inval_snapshot_s2,
  output logic [XL_PIN_SLOTS-1:0] pipe_inval_released,
  output logic [NUM_FUNC-1:0] pipe_raised,
  output logic [NUM_FUNC-1:0] pipe_busy
);

  localparam int INFLIGHT_W = 2;

  // A scrub holds S0 only in the cycle that it writes, because it clears dead
  // entries only, which no lookup, kill or victim choice reads as live.
  function automatic logic writes_ram(pipe_kind_e kind, inv_scope_e scope);
    return (kind == OP_FILL) || ((kind == OP_INVAL) && (scope == INV_PAGE));
  endfunction

  function automatic logic raises_gen(pipe_kind_e kind, inv_scope_e scope);
    return (kind == OP_RAISE) || ((kind == OP_INVAL) && (scope != INV_PAGE));
  endfunction

  function automatic logic answers(pipe_kind_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_DELIVER);
  endfunction

  // Functions above the last VF own no state and index entry 0
  function automatic logic [FUNC_W-1:0] func_index(logic [FUNC_W-1:0] func);
    return (func > FUNC_W'(NUM_VF)) ? '0 : func;
  endfunction

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  logic                         s1_valid_q;
  pipe_op_t                     s1_q;
  logic                         s2_valid_q;
  pipe_op_t                     s2_q;
  logic                         s3_valid_q;
  pipe_kind_e                   s3_kind_q;
  inv_scope_e                   s3_scope_q;
  logic       [XL_CLIENT_W-1:0] s3_client_q;
  xlate_req_t                   s3_req_q;
  logic       [   XL_SET_W-1:0] s3_set_q;

  tlb_entry_t                   s2_entry_q       [XL_WAYS];
  logic       [    XL_WAYS-1:0] s2_match_q;
  logic       [    XL_WAYS-1:0] s2_live_q;
  logic       [    XL_WAYS-1:0] s2_pinned_q;
  logic                         s2_disabled_q;
  logic                         s2_range_q;
  logic                         s2_quiesce_q;

  // ===========================================================================
  // Way RAMs
  // ===========================================================================

  logic                         init_active_q;
  logic                         s0_read;
  pipe_op_t                     s0_op;
  logic       [    XL_WAYS-1:0] ram_write_s2;
  tlb_entry_t                   ram_write_data_s2[XL_WAYS];
  tlb_entry_t                   ram_read_data    [XL_WAYS];

  hep_xlate_tlb u_tlb (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .tlb_pipe_init_active  (init_active_q),
    .pipe_tlb_read_s0      (s0_read),
    .pipe_tlb_set_s0       (s0_op.set),
    .pipe_tlb_write_s2     (ram_write_s2),
    .pipe_tlb_set_s2       (s2_q.set),
    .pipe_tlb_write_data_s2(ram_write_data_s2),
    .tlb_pipe_read_data_s1 (ram_read_data)
  );

  // ===========================================================================
  // Generations and scrub
  // ===========================================================================

  logic [NUM_FUNC-1:0][XL_GEN_W-1:0] gen_q;
  logic [NUM_FUNC-1:0]               raise_ok;
  logic [NUM_FUNC-1:0]               command_raise_ok;
  logic                              scrub_ready;
  logic                              scrub_due;
  logic [XL_SET_W-1:0]               scrub_set_q;
  logic                              sweep_end;
  logic                              raise_s2;
  logic [  FUNC_W-1:0]               raise_func_s2;
  logic                              take_scrub;

  hep_xlate_gen u_gen (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_func_ctrl          (cfg_func_ctrl),
    .pipe_gen_init_active   (init_active_q),
    .pipe_gen_raise_s2      (raise_s2),
    .pipe_gen_raise_func_s2 (raise_func_s2),
    .pipe_gen_reset_raise_s2(s2_valid_q && (s2_q.kind == OP_RAISE)),
    .pipe_gen_scrub_take    (take_scrub),
    .pipe_gen_sweep_end_s2  (sweep_end),
    .gen_pipe_gen           (gen_q),
    .gen_pipe_raise_ok      (raise_ok),
    .gen_pipe_command_ok    (command_raise_ok),
    .gen_pipe_scrub_ready   (scrub_ready),
    .gen_pipe_scrub_due     (scrub_due),
    .gen_pipe_scrub_set     (scrub_set_q),
    .gen_pipe_raised        (pipe_raised)
  );

  // ===========================================================================
  // Pin table
  // ===========================================================================

  logic                     take_pin_s2;
  pin_entry_t               take_entry_s2;
  logic       [XL_WAYS-1:0] s1_pinned;

  hep_xlate_pins u_pins (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .client_xlate_release_valid(client_xlate_release_valid),
    .client_xlate_release      (client_xlate_release),
    .pipe_pins_take_s2         (take_pin_s2),
    .pipe_pins_client_s2       (s2_q.client),
    .pipe_pins_ctx_s2          (s2_q.req.ctx),
    .pipe_pins_entry_s2        (take_entry_s2),
    .pipe_pins_set_s1          (s1_q.set),
    .pins_pipe_pinned_s1       (s1_pinned),
    .pipe_pins_func_s1         (s1_q.req.func),
    .pipe_pins_first_s1        (s1_q.first),
    .pipe_pins_limit_s1        (s1_q.limit),
    .pins_inval_snapshot_s2    (pipe_inval_snapshot_s2),
    .pins_inval_released       (pipe_inval_released)
  );

  // ===========================================================================
  // Client request buffers
  // ===========================================================================

  logic                      held_valid[NUM_XL_CLIENTS];
  xlate_req_t                held_req  [NUM_XL_CLIENTS];
  logic                      held_take [NUM_XL_CLIENTS];
  logic       [NUM_FUNC-1:0] held_busy;

  hep_xlate_intake u_intake (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .client_xlate_req_valid(client_xlate_req_valid),
    .client_xlate_req      (client_xlate_req),
    .xlate_client_req_ready(xlate_client_req_ready),
    .intake_pipe_valid     (held_valid),
    .intake_pipe_req       (held_req),
    .pipe_intake_take      (held_take),
    .intake_pipe_busy      (held_busy)
  );

  // ===========================================================================
  // S0: arbitration
  // ===========================================================================

  // Hazards are avoided by holding S0, not by forwarding RAM data. After a
  // fill or a page kill issues, S0 stays idle for two cycles, so every later
  // op reads the set after the write. Pins and generation raises decided in
  // S2 are forwarded one cycle to the op behind them.

  logic                      s0_blocked;
  logic                      s0_held;
  logic                      scrub_write_s2;
  logic                      s0_raise_busy;
  logic [    INFLIGHT_W-1:0] s0_inflight;
  logic [XL_FAULT_CNT_W-1:0] fault_count;
  logic                      s0_credit;
  logic                      s0_replay_credit;
  logic                      raise_pending;
  logic [        FUNC_W-1:0] raise_pick;
  logic                      scrub_boost;
  logic                      take_fill;
  logic                      take_raise;
  logic                      take_inval;
  logic                      take_boost;
  logic                      take_replay;
  logic                      take_client;
  logic [   XL_CLIENT_W-1:0] client_pick;
  logic                      client_any;
  logic [   XL_CLIENT_W-1:0] client_rr_q;
  logic                      s0_issue;
  logic                      inval_raises;
  logic                      inval_raise_ok;

  assign s0_blocked = init_active_q || (s1_valid_q && writes_ram(
    s1_q.kind, s1_q.scope
  )) || (s2_valid_q && writes_ram(
    s2_q.kind, s2_q.scope
  )) || scrub_write_s2;
  assign s0_raise_busy = (s1_valid_q && raises_gen(
    s1_q.kind, s1_q.scope
  )) || (s2_valid_q && raises_gen(
    s2_q.kind, s2_q.scope
  ));

  // Fault FIFO and waiter space for every lookup that may still need one
  assign s0_inflight = INFLIGHT_W'(s1_valid_q && answers(
    s1_q.kind
  )) + INFLIGHT_W'(s2_valid_q && answers(
    s2_q.kind
  )) + INFLIGHT_W'(s3_valid_q && answers(
    s3_kind_q
  ));
  // A replay frees its own waiter as it issues, so it needs one waiter less
  assign s0_credit = (32'(fault_count) + 32'(s0_inflight) < XL_FAULT_DEPTH) &&
      (walk_pipe_waiters_free > XL_WAITER_CNT_W'(s0_inflight));
  assign s0_replay_credit = (32'(fault_count) + 32'(s0_inflight) < XL_FAULT_DEPTH) &&
      (walk_pipe_waiters_free >= XL_WAITER_CNT_W'(s0_inflight));

  // Lowest function whose reset waits for its raise, as a one-hot found by a
  // prefix OR, so the pick and its flag are trees rather than a chain
  logic [NUM_FUNC-1:0] raise_wanted;
  logic [NUM_FUNC-1:0] raise_below;
  logic [NUM_FUNC-1:0] raise_onehot;
  logic                raise_pick_ok;

  always_comb begin
    raise_wanted = cfg_func_ctrl.reset_req & ~pipe_raised;
    raise_below  = raise_wanted;
    for (int shift = 1; shift < NUM_FUNC; shift = 2 * shift) begin
      raise_below = raise_below | (raise_below << shift);
    end
    raise_onehot  = raise_wanted & ~(raise_below << 1);
    raise_pending = raise_wanted != '0;
    raise_pick_ok = (raise_onehot & raise_ok) != '0;
    raise_pick    = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      raise_pick = raise_pick | (raise_onehot[f] ? FUNC_W'(f) : '0);
    end
  end

  assign inval_raises = inval_pipe_cmd.scope != INV_PAGE;
  assign inval_raise_ok = flag_of(command_raise_ok, inval_pipe_cmd.func);
  assign scrub_boost    = (raise_pending && !raise_pick_ok) ||
      (inval_pipe_valid && inval_raises && !inval_raise_ok);

  always_comb begin
    client_any  = 1'b0;
    client_pick = '0;
    for (int k = NUM_XL_CLIENTS - 1; k >= 0; k--) begin
      logic [XL_CLIENT_W:0] c;
      c = {1'b0, client_rr_q} + (XL_CLIENT_W + 1)'(k);
      if (c >= (XL_CLIENT_W + 1)'(NUM_XL_CLIENTS)) begin
        c = c - (XL_CLIENT_W + 1)'(NUM_XL_CLIENTS);
      end
      for (int i = 0; i < NUM_XL_CLIENTS; i++) begin
        if ((32'(c) == i) && held_valid[i]) begin
          client_any  = 1'b1;
          client_pick = XL_CLIENT_W'(i);
        end
      end
    end
  end

  // A scrub that has waited too long goes ahead of every other op, which
  // bounds the sweep pass under any lookup load.
  assign s0_held = s0_blocked || scrub_due;
  assign take_fill = !s0_held && walk_pipe_fill_valid;
  assign take_raise = !s0_held && !take_fill && raise_pending && raise_pick_ok && !s0_raise_busy;
  assign take_inval = !s0_held && !take_fill && !take_raise && inval_pipe_valid &&
      (!inval_raises || (inval_raise_ok && !s0_raise_busy));
  assign take_boost = !s0_held && !take_fill && !take_raise && !take_inval && scrub_boost &&
      scrub_ready;
  assign take_replay = !s0_held && !take_fill && !take_raise && !take_inval && !take_boost &&
      s0_replay_credit && walk_pipe_replay_valid;
  assign take_client = !s0_held && !take_fill && !take_raise && !take_inval && !take_boost &&
      !take_replay && s0_credit && client_any;
  assign take_scrub = (!s0_blocked && scrub_due) || take_boost || (!s0_held && !take_fill &&
      !take_raise && !take_inval && !take_replay && !take_client && scrub_ready);

  assign s0_issue = take_fill || take_raise || take_inval || take_replay || take_client ||
      take_scrub;

  assign pipe_walk_fill_ready = take_fill;
  assign pipe_inval_ready = take_inval;
  assign pipe_walk_replay_ready = take_replay;

  always_comb begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      held_take[c] = take_client && (32'(client_pick) == c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_rr_q <= '0;
    end else if (take_client) begin
      client_rr_q <= (client_pick == XL_CLIENT_W'(NUM_XL_CLIENTS - 1)) ? '0 : client_pick + 1'b1;
    end
  end

  // Each source hashes its own set, so only the select lies between the
  // arbitration and the RAM address. The client arrays are padded to every
  // value of the pick.
  localparam int CLIENT_SLOTS = 1 << XL_CLIENT_W;

  logic       [XL_SET_W-1:0] client_set[CLIENT_SLOTS];
  xlate_req_t                client_req[CLIENT_SLOTS];
  logic       [XL_SET_W-1:0] s0_set;

  always_comb begin
    for (int c = 0; c < CLIENT_SLOTS; c++) begin
      client_set[c] = '0;
      client_req[c] = '0;
    end
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      client_set[c] = set_hash(held_req[c].func, held_req[c].iova[XL_IOVA_TOP-1:PAGE_SHIFT]);
      client_req[c] = held_req[c];
    end
  end

  always_comb begin
    s0_set = '0;
    if (take_scrub) begin
      s0_set = scrub_set_q;
    end else if (take_fill) begin
      s0_set = set_hash(walk_pipe_fill.func, XL_VPN_W'(walk_pipe_fill.vpn));
    end else if (take_raise) begin
      s0_set = set_hash(raise_pick, '0);
    end else if (take_inval) begin
      s0_set = set_hash(inval_pipe_cmd.func, inval_pipe_cmd.page[XL_IOVA_TOP-1:PAGE_SHIFT]);
    end else if (take_replay) begin
      s0_set =
        set_hash(walk_pipe_replay.req.func, walk_pipe_replay.req.iova[XL_IOVA_TOP-1:PAGE_SHIFT]);
    end else if (take_client) begin
      s0_set = client_set[client_pick];
    end
  end

  // Operation
  always_comb begin
    s0_op = '0;
    if (take_fill) begin
      s0_op.kind     = OP_FILL;
      s0_op.req.func = walk_pipe_fill.func;
      s0_op.req.iova = IOVA_W'({walk_pipe_fill.vpn, PAGE_SHIFT'(0)});
      s0_op.walker   = walk_pipe_fill.walker;
      s0_op.size     = walk_pipe_fill.size;
      s0_op.read     = walk_pipe_fill.read;
      s0_op.write    = walk_pipe_fill.write;
      s0_op.ppn      = walk_pipe_fill.ppn;
    end else if (take_raise) begin
      s0_op.kind     = OP_RAISE;
      s0_op.req.func = raise_pick;
      s0_op.scope    = INV_FUNC;
      s0_op.limit    = XL_BOUND_MAX;
    end else if (take_inval) begin
      s0_op.kind     = OP_INVAL;
      s0_op.req.func = inval_pipe_cmd.func;
      s0_op.req.iova = inval_pipe_cmd.page;
      s0_op.cmd      = inval_pipe_cmd.cmd;
      s0_op.scope    = inval_pipe_cmd.scope;
      s0_op.first    = inval_pipe_cmd.first;
      s0_op.limit    = inval_pipe_cmd.limit;
    end else if (take_scrub) begin
      s0_op.kind = OP_SCRUB;
    end else if (take_replay) begin
      s0_op.kind   = (walk_pipe_replay.status == XL_OK) ? OP_LOOKUP : OP_DELIVER;
      s0_op.client = walk_pipe_replay.client;
      s0_op.req    = walk_pipe_replay.req;
      s0_op.status = walk_pipe_replay.status;
    end else if (take_client) begin
      s0_op.kind   = OP_LOOKUP;
      s0_op.client = client_pick;
      s0_op.req    = client_req[client_pick];
    end
    s0_op.set = s0_set;
  end

  assign s0_read = s0_issue && ((s0_op.kind == OP_LOOKUP) || (s0_op.kind == OP_FILL) ||
      (s0_op.kind == OP_SCRUB) || ((s0_op.kind == OP_INVAL) && (s0_op.scope == INV_PAGE)));

  // ===========================================================================
  // S1: compare
  // ===========================================================================

  logic [  XL_VPN_W-1:0] s1_vpn;
  logic [  XL_GEN_W-1:0] s1_gen;
  logic [   XL_WAYS-1:0] s1_match;
  logic [   XL_WAYS-1:0] s1_live;
  logic                  s1_disabled;
  logic                  s1_range;
  logic [XL_LEVEL_W-1:0] s1_levels;

  assign s1_vpn    = s1_q.req.iova[XL_IOVA_TOP-1:PAGE_SHIFT];
  assign s1_gen    = gen_of(gen_q, s1_q.req.func);
  assign s1_levels = levels_of(regs_pipe_levels, s1_q.req.func);

  always_comb begin
    for (int w = 0; w < XL_WAYS; w++) begin
      s1_match[w] = ram_read_data[w].valid && (ram_read_data[w].func == s1_q.req.func) &&
          (ram_read_data[w].gen == s1_gen) &&
          ((s1_vpn & ~size_mask(ram_read_data[w].size)) == ram_read_data[w].vpn);
      s1_live[w] = ram_read_data[w].valid &&
        (ram_read_data[w].gen == gen_of(gen_q, ram_read_data[w].func));
    end
  end

  assign s1_disabled = (s1_q.req.func == '0) || (s1_q.req.func > FUNC_W'(NUM_VF)) || !flag_of(
    cfg_pipe_open, s1_q.req.func
  ) || !flag_of(
    regs_pipe_enable, s1_q.req.func
  ) || (s1_levels == '0);

  always_comb begin
    case (s1_levels)
      2'd1:    s1_range = s1_q.req.iova[IOVA_W-1:PAGE_SHIFT+PT_INDEX_W] != '0;
      2'd2:    s1_range = s1_q.req.iova[IOVA_W-1:PAGE_SHIFT+2*PT_INDEX_W] != '0;
      default: s1_range = s1_q.req.iova[IOVA_W-1:XL_IOVA_TOP] != '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_entry_q    <= ram_read_data;
      s2_match_q    <= s1_match;
      s2_live_q     <= s1_live;
      s2_pinned_q   <= s1_pinned;
      s2_disabled_q <= s1_disabled;
      s2_range_q    <= s1_range;
      s2_quiesce_q  <= flag_of(cfg_func_ctrl.quiesce_req, s1_q.req.func);
    end
  end

  // ===========================================================================
  // S2: decide
  // ===========================================================================

  logic                         s3_took_pin_q;
  logic          [XL_WAY_W-1:0] s3_way_q;
  logic                         raise_forward;
  logic          [ XL_WAYS-1:0] s2_hits;
  logic                         s2_hit;
  logic          [XL_WAY_W-1:0] s2_hit_way;
  page_size_e                   s2_hit_size;
  logic          [XL_VPN_W-1:0] s2_hit_vpn;
  logic          [XL_PPN_W-1:0] s2_hit_ppn;
  logic                         s2_hit_read;
  logic                         s2_hit_write;
  logic                         s2_allowed;
  logic          [ XL_WAYS-1:0] s2_pinned;
  logic          [XL_VPN_W-1:0] s2_vpn;
  logic          [  FUNC_W-1:0] s2_func;
  logic                         s2_lookup;
  logic                         s2_answer;
  xlate_status_e                s2_status;
  logic                         s2_miss;
  logic                         fill_drop;
  logic                         fill_small;
  logic                         fill_write;
  logic          [XL_WAY_W-1:0] fill_way;
  tlb_entry_t                   fill_entry;
  logic          [ XL_WAYS-1:0] kill_ways;
  logic                         in_space;

  assign s2_vpn = s2_q.req.iova[XL_IOVA_TOP-1:PAGE_SHIFT];
  assign s2_func = func_index(s2_q.req.func);

  // A raise decided in the previous cycle is not yet in the S1 compare
  assign raise_forward = s3_valid_q && raises_gen(
    s3_kind_q, s3_scope_q
  ) && (s3_req_q.func == s2_q.req.func);
  assign s2_hits = raise_forward ? '0 : s2_match_q;

  always_comb begin
    s2_hit     = 1'b0;
    s2_hit_way = '0;
    for (int w = XL_WAYS - 1; w >= 0; w--) begin
      if (s2_hits[w]) begin
        s2_hit     = 1'b1;
        s2_hit_way = XL_WAY_W'(w);
      end
    end
  end

  assign s2_hit_size  = s2_entry_q[s2_hit_way].size;
  assign s2_hit_vpn   = s2_entry_q[s2_hit_way].vpn;
  assign s2_hit_ppn   = s2_entry_q[s2_hit_way].ppn;
  assign s2_hit_read  = s2_entry_q[s2_hit_way].read;
  assign s2_hit_write = s2_entry_q[s2_hit_way].write;
  assign s2_allowed   = (s2_q.req.access == ACCESS_WRITE) ? s2_hit_write : s2_hit_read;

  // A pin taken in the previous cycle is not yet in the S1 pin compare
  always_comb begin
    s2_pinned = s2_pinned_q;
    if (s3_valid_q && s3_took_pin_q && (s3_set_q == s2_q.set)) begin
      s2_pinned[s3_way_q] = 1'b1;
    end
  end

  // Lookup outcome
  assign s2_lookup = s2_valid_q && (s2_q.kind == OP_LOOKUP);

  // A walk's fault takes the function state of S1 like any lookup, so that one
  // answered during its function's reset is refused without a record. The
  // client would otherwise see a fault that has no record.
  always_comb begin
    s2_status = XL_OK;
    s2_miss   = 1'b0;
    if (s2_disabled_q) begin
      s2_status = XL_VF_DISABLED;
    end else if (s2_q.kind == OP_DELIVER) begin
      s2_status = s2_q.status;
    end else if (s2_range_q) begin
      s2_status = XL_OUT_OF_RANGE;
    end else if (!s2_hit) begin
      s2_miss = 1'b1;
    end else if (!s2_allowed) begin
      s2_status = XL_PERMISSION;
    end
  end

  assign s2_answer            = s2_valid_q && answers(s2_q.kind) && s2_q.req.pin && !s2_miss;
  assign take_pin_s2          = s2_lookup && s2_q.req.pin && !s2_miss && (s2_status == XL_OK);

  assign take_entry_s2.func   = s2_q.req.func;
  assign take_entry_s2.vpn    = s2_hit_vpn;
  assign take_entry_s2.size   = s2_hit_size;
  assign take_entry_s2.handle = '{set: s2_q.set, way: s2_hit_way};

  // Fill: a restarted or aborted walk drops its leaf, and a walk that an
  // invalidation outside its page overtook fills a 4 KB entry only, because
  // its large leaf may cover invalidated pages.
  assign fill_drop            = walk_pipe_drop[s2_q.walker];
  assign fill_small           = walk_pipe_stale[s2_q.walker];

  always_comb begin
    page_size_e                size;
    logic       [XL_VPN_W-1:0] mask;
    logic       [XL_VPN_W-1:0] low_bits;
    size             = fill_small ? PAGE_4K : s2_q.size;
    mask             = size_mask(size);
    low_bits         = s2_vpn & size_mask(s2_q.size) & ~mask;
    fill_entry.valid = 1'b1;
    fill_entry.func  = s2_q.req.func;
    fill_entry.gen   = gen_of(gen_q, s2_q.req.func);
    fill_entry.size  = size;
    fill_entry.vpn   = s2_vpn & ~mask;
    fill_entry.read  = s2_q.read;
    fill_entry.write = s2_q.write;
    fill_entry.ppn   = (s2_q.ppn & ~XL_PPN_W'(size_mask(s2_q.size))) | XL_PPN_W'(low_bits);
  end

  // Victim
  hep_xlate_victim u_victim (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_victim_fill_s2  (s2_valid_q && (s2_q.kind == OP_FILL) && !fill_drop && !s2_hit),
    .pipe_victim_pinned_s2(s2_pinned),
    .pipe_victim_live_s2  (s2_live_q),
    .victim_pipe_write_s2 (fill_write),
    .victim_pipe_way_s2   (fill_way)
  );

  // Kills and scrub
  assign in_space = s2_q.req.iova[IOVA_W-1:XL_IOVA_TOP] == '0;

  always_comb begin
    scrub_write_s2 = 1'b0;
    for (int w = 0; w < XL_WAYS; w++) begin
      if (s2_valid_q && (s2_q.kind == OP_SCRUB) && s2_entry_q[w].valid && !s2_live_q[w]) begin
        scrub_write_s2 = 1'b1;
      end
    end
  end

  always_comb begin
    kill_ways = '0;
    if (s2_valid_q && (s2_q.kind == OP_INVAL) && (s2_q.scope == INV_PAGE) && in_space) begin
      kill_ways = s2_hits;
    end else if (s2_valid_q && (s2_q.kind == OP_SCRUB)) begin
      for (int w = 0; w < XL_WAYS; w++) begin
        kill_ways[w] = s2_entry_q[w].valid && !s2_live_q[w];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < XL_WAYS; w++) begin
      ram_write_s2[w]            = kill_ways[w] || (fill_write && (fill_way == XL_WAY_W'(w)));
      ram_write_data_s2[w]       = s2_entry_q[w];
      ram_write_data_s2[w].valid = 1'b0;
      if (fill_write && (fill_way == XL_WAY_W'(w))) begin
        ram_write_data_s2[w] = fill_entry;
      end
    end
  end

  assign sweep_end = s2_valid_q && (s2_q.kind == OP_SCRUB) && (s2_q.set == '1);

  // Generation raise, walker and walk-cache effects
  assign raise_s2 = s2_valid_q && raises_gen(
    s2_q.kind, s2_q.scope
  ) && (s2_q.req.func <= FUNC_W'(NUM_VF));
  assign raise_func_s2 = s2_func;

  assign pipe_walk_kill_valid_s2          = s2_valid_q &&
      ((s2_q.kind == OP_INVAL) || (s2_q.kind == OP_RAISE));
  assign pipe_walk_kill_s2.func = s2_q.req.func;
  assign pipe_walk_kill_s2.page_only = s2_q.scope == INV_PAGE;
  assign pipe_walk_kill_s2.vpn = s2_vpn;
  assign pipe_walk_kill_s2.first = s2_q.first;
  assign pipe_walk_kill_s2.limit = s2_q.limit;

  assign pipe_walk_fill_done_s2 = s2_valid_q && (s2_q.kind == OP_FILL);
  assign pipe_walk_fill_walker_s2 = s2_q.walker;

  // Snapshot of pins in the command range
  assign pipe_inval_done_s2 = s2_valid_q && (s2_q.kind == OP_INVAL);
  assign pipe_inval_cmd_s2 = s2_q.cmd;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic                         s3_answer_q;
  logic                         s3_fault_q;
  logic                         s3_miss_q;
  xlate_status_e                s3_status_q;
  page_size_e                   s3_size_q;
  logic          [XL_PPN_W-1:0] s3_ppn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s3_took_pin_q <= 1'b0;
      s3_answer_q   <= 1'b0;
      s3_fault_q    <= 1'b0;
      s3_miss_q     <= 1'b0;
    end else begin
      s1_valid_q    <= s0_issue;
      s2_valid_q    <= s1_valid_q;
      s3_valid_q    <= s2_valid_q;
      s3_took_pin_q <= take_pin_s2;
      s3_answer_q   <= s2_answer;
      // A function in reset gets its lookups refused without fault records,
      // because they only report the reset itself. Its quiesce flag is taken
      // in S1 with the other function checks.
      s3_fault_q    <= s2_answer && (s2_status != XL_OK) && !s2_quiesce_q;
      s3_miss_q     <= s2_lookup && s2_miss;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_issue) begin
      s1_q <= s0_op;
    end
    if (s1_valid_q) begin
      s2_q <= s1_q;
    end
    if (s2_valid_q) begin
      s3_kind_q   <= s2_q.kind;
      s3_scope_q  <= s2_q.scope;
      s3_client_q <= s2_q.client;
      s3_req_q    <= s2_q.req;
      s3_set_q    <= s2_q.set;
      s3_status_q <= s2_status;
      s3_size_q   <= s2_hit_size;
      s3_ppn_q    <= s2_hit_ppn;
      s3_way_q    <= s2_hit_way;
    end
  end

  // ===========================================================================
  // S3: response, fault record, miss
  // ===========================================================================

  logic fault_push_ready;

  hep_xlate_answer u_answer (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_answer_valid_s3   (s3_answer_q),
    .pipe_answer_fault_s3   (s3_fault_q),
    .pipe_answer_client_s3  (s3_client_q),
    .pipe_answer_ctx_s3     (s3_req_q.ctx),
    .pipe_answer_func_s3    (s3_req_q.func),
    .pipe_answer_iova_s3    (s3_req_q.iova),
    .pipe_answer_access_s3  (s3_req_q.access),
    .pipe_answer_status_s3  (s3_status_q),
    .pipe_answer_size_s3    (s3_size_q),
    .pipe_answer_ppn_s3     (s3_ppn_q),
    .pipe_answer_set_s3     (s3_set_q),
    .pipe_answer_way_s3     (s3_way_q),
    .xlate_client_rsp_valid (xlate_client_rsp_valid),
    .xlate_client_rsp       (xlate_client_rsp),
    .xlate_irq_fault_valid  (xlate_irq_fault_valid),
    .xlate_irq_fault        (xlate_irq_fault),
    .irq_xlate_fault_ready  (irq_xlate_fault_ready),
    .answer_pipe_fault_count(fault_count),
    .answer_fault_push_ready(fault_push_ready)
  );

  assign pipe_walk_miss_valid_s3 = s3_miss_q;
  assign pipe_walk_miss_s3       = '{client: s3_client_q, req: s3_req_q, status: XL_OK};

  // ===========================================================================
  // Functions with lookups in flight
  // ===========================================================================

  logic              s4_valid_q;
  logic [FUNC_W-1:0] s4_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s4_func_q  <= '0;
    end else begin
      s4_valid_q <= s3_valid_q && answers(s3_kind_q);
      s4_func_q  <= s3_req_q.func;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_busy <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        pipe_busy[f] <= held_busy[f] ||
          (s1_valid_q && answers(s1_q.kind) && (32'(s1_q.req.func) == f)) ||
          (s2_valid_q && answers(s2_q.kind) && (32'(s2_q.req.func) == f)) ||
          (s3_valid_q && answers(s3_kind_q) && (32'(s3_req_q.func) == f)) ||
          (s4_valid_q && (32'(s4_func_q) == f));
      end
    end
  end

endmodule
