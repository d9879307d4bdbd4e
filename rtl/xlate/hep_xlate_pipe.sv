// =============================================================================
// hep_xlate_pipe.sv : IOTLB lookup pipeline, pins and generations
// =============================================================================

module hep_xlate_pipe
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  int WALKERS   = XL_WALKERS,
  parameter  int PIN_CTXS  = XL_CTXS,
  localparam int WALKER_W  = $clog2(WALKERS),
  localparam int PIN_SLOTS = pin_base(NUM_XL_CLIENTS, PIN_CTXS)
) (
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
  input logic [WALKERS-1:0] walk_pipe_drop,
  input logic [WALKERS-1:0] walk_pipe_stale,
  output logic pipe_walk_miss_valid_s3,
  output replay_t pipe_walk_miss_s3,
  output logic pipe_walk_fill_done_s2,
  output logic [WALKER_W-1:0] pipe_walk_fill_walker_s2,
  output logic [FUNC_W-1:0] pipe_walk_kill_func_s1,
  output logic [XL_BOUND_W-1:0] pipe_walk_kill_first_s1,
  output logic [XL_BOUND_W-1:0] pipe_walk_kill_limit_s1,
  output logic pipe_walk_kill_valid_s2,
  output kill_t pipe_walk_kill_s2,
  input logic inval_pipe_valid,
  input inval_t inval_pipe_cmd,
  output logic pipe_inval_ready,
  output logic pipe_inval_done_s2,
  output logic [XL_CMD_W-1:0] pipe_inval_cmd_s2,
  output logic [PIN_SLOTS-1:0] pipe_inval_snapshot_s2,
  output logic [PIN_SLOTS-1:0] pipe_inval_released,
  output logic [NUM_FUNC-1:0] pipe_raised,
  output logic [NUM_FUNC-1:0] pipe_busy
);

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

  hep_xlate_pins #(
    .PIN_CTXS(PIN_CTXS)
  ) u_pins (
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
  logic                      scrub_write_s2;
  logic                      s0_raise_busy;
  logic [ XL_INFLIGHT_W-1:0] s0_inflight;
  logic [XL_FAULT_CNT_W-1:0] fault_count;
  logic                      s0_issue;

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
  assign s0_inflight = XL_INFLIGHT_W'(s1_valid_q && answers(
    s1_q.kind
  )) + XL_INFLIGHT_W'(s2_valid_q && answers(
    s2_q.kind
  )) + XL_INFLIGHT_W'(s3_valid_q && answers(
    s3_kind_q
  ));

  hep_xlate_issue u_issue (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_func_ctrl         (cfg_func_ctrl),
    .pipe_issue_blocked    (s0_blocked),
    .pipe_issue_raise_busy (s0_raise_busy),
    .pipe_issue_inflight   (s0_inflight),
    .pipe_issue_fault_count(fault_count),
    .walk_pipe_waiters_free(walk_pipe_waiters_free),
    .gen_issue_raised      (pipe_raised),
    .gen_issue_raise_ok    (raise_ok),
    .gen_issue_command_ok  (command_raise_ok),
    .gen_issue_scrub_ready (scrub_ready),
    .gen_issue_scrub_due   (scrub_due),
    .gen_issue_scrub_set   (scrub_set_q),
    .issue_gen_scrub_take  (take_scrub),
    .walk_pipe_fill_valid  (walk_pipe_fill_valid),
    .walk_pipe_fill        (walk_pipe_fill),
    .pipe_walk_fill_ready  (pipe_walk_fill_ready),
    .walk_pipe_replay_valid(walk_pipe_replay_valid),
    .walk_pipe_replay      (walk_pipe_replay),
    .pipe_walk_replay_ready(pipe_walk_replay_ready),
    .inval_pipe_valid      (inval_pipe_valid),
    .inval_pipe_cmd        (inval_pipe_cmd),
    .pipe_inval_ready      (pipe_inval_ready),
    .intake_pipe_valid     (held_valid),
    .intake_pipe_req       (held_req),
    .pipe_intake_take      (held_take),
    .issue_pipe_valid_s0   (s0_issue),
    .issue_pipe_op_s0      (s0_op),
    .issue_tlb_read_s0     (s0_read)
  );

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
  assign fill_drop            = walk_pipe_drop[WALKER_W'(s2_q.walker)];
  assign fill_small           = walk_pipe_stale[WALKER_W'(s2_q.walker)];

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

  // The walkers compare their pages with the range one cycle ahead
  assign pipe_walk_kill_func_s1 = s1_q.req.func;
  assign pipe_walk_kill_first_s1 = s1_q.first;
  assign pipe_walk_kill_limit_s1 = s1_q.limit;

  assign pipe_walk_kill_valid_s2          = s2_valid_q &&
      ((s2_q.kind == OP_INVAL) || (s2_q.kind == OP_RAISE));
  assign pipe_walk_kill_s2.func = s2_q.req.func;
  assign pipe_walk_kill_s2.page_only = s2_q.scope == INV_PAGE;
  assign pipe_walk_kill_s2.vpn = s2_vpn;

  assign pipe_walk_fill_done_s2 = s2_valid_q && (s2_q.kind == OP_FILL);
  assign pipe_walk_fill_walker_s2 = WALKER_W'(s2_q.walker);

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
