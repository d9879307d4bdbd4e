// =============================================================================
// hep_xlate_issue.sv : lookup pipeline arbitration into S0
// =============================================================================

module hep_xlate_issue
  import hep_pkg::*;
  import hep_xlate_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  func_ctrl_t                       cfg_func_ctrl,
  input  logic                             pipe_issue_blocked,
  input  logic                             pipe_issue_raise_busy,
  input  logic       [  XL_INFLIGHT_W-1:0] pipe_issue_inflight,
  input  logic       [ XL_FAULT_CNT_W-1:0] pipe_issue_fault_count,
  input  logic       [XL_WAITER_CNT_W-1:0] walk_pipe_waiters_free,
  input  logic       [       NUM_FUNC-1:0] gen_issue_raised,
  input  logic       [       NUM_FUNC-1:0] gen_issue_raise_ok,
  input  logic       [       NUM_FUNC-1:0] gen_issue_command_ok,
  input  logic                             gen_issue_scrub_ready,
  input  logic                             gen_issue_scrub_due,
  input  logic       [       XL_SET_W-1:0] gen_issue_scrub_set,
  output logic                             issue_gen_scrub_take,
  input  logic                             walk_pipe_fill_valid,
  input  fill_t                            walk_pipe_fill,
  output logic                             pipe_walk_fill_ready,
  input  logic                             walk_pipe_replay_valid,
  input  replay_t                          walk_pipe_replay,
  output logic                             pipe_walk_replay_ready,
  input  logic                             inval_pipe_valid,
  input  inval_t                           inval_pipe_cmd,
  output logic                             pipe_inval_ready,
  input  logic                             intake_pipe_valid     [NUM_XL_CLIENTS],
  input  xlate_req_t                       intake_pipe_req       [NUM_XL_CLIENTS],
  output logic                             pipe_intake_take      [NUM_XL_CLIENTS],
  output logic                             issue_pipe_valid_s0,
  output pipe_op_t                         issue_pipe_op_s0,
  output logic                             issue_tlb_read_s0
);

  logic                       s0_held;
  logic                       s0_credit;
  logic                       s0_replay_credit;
  logic                       raise_pending;
  logic     [     FUNC_W-1:0] raise_pick;
  logic                       scrub_boost;
  logic                       take_fill;
  logic                       take_raise;
  logic                       take_inval;
  logic                       take_boost;
  logic                       take_replay;
  logic                       take_client;
  logic                       take_scrub;
  logic     [XL_CLIENT_W-1:0] client_pick;
  logic                       client_any;
  logic     [XL_CLIENT_W-1:0] client_rr_q;
  logic                       s0_issue;
  logic                       s0_read;
  pipe_op_t                   s0_op;
  logic                       inval_raises;
  logic                       inval_raise_ok;

  // ===========================================================================
  // Credits
  // ===========================================================================

  // Fault FIFO space for every lookup in flight. A replay frees its own
  // waiter as it issues, so it needs one waiter less.
  logic                       fault_space;

  assign fault_space = 32'(pipe_issue_fault_count) + 32'(pipe_issue_inflight) < XL_FAULT_DEPTH;
  assign s0_credit = fault_space &&
      (walk_pipe_waiters_free > XL_WAITER_CNT_W'(pipe_issue_inflight));
  assign s0_replay_credit = fault_space &&
      (walk_pipe_waiters_free >= XL_WAITER_CNT_W'(pipe_issue_inflight));

  // ===========================================================================
  // Function reset raises
  // ===========================================================================

  // Lowest function whose reset waits for its raise, as a one-hot found by a
  // prefix OR, so the pick and its flag are trees rather than a chain
  logic [NUM_FUNC-1:0] raise_wanted;
  logic [NUM_FUNC-1:0] raise_below;
  logic [NUM_FUNC-1:0] raise_onehot;
  logic                raise_pick_ok;

  always_comb begin
    raise_wanted = cfg_func_ctrl.reset_req & ~gen_issue_raised;
    raise_below  = raise_wanted;
    for (int shift = 1; shift < NUM_FUNC; shift = 2 * shift) begin
      raise_below = raise_below | (raise_below << shift);
    end
    raise_onehot  = raise_wanted & ~(raise_below << 1);
    raise_pending = raise_wanted != '0;
    raise_pick_ok = (raise_onehot & gen_issue_raise_ok) != '0;
    raise_pick    = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      raise_pick = raise_pick | (raise_onehot[f] ? FUNC_W'(f) : '0);
    end
  end

  assign inval_raises = inval_pipe_cmd.scope != INV_PAGE;
  assign inval_raise_ok = flag_of(gen_issue_command_ok, inval_pipe_cmd.func);
  assign scrub_boost    = (raise_pending && !raise_pick_ok) ||
      (inval_pipe_valid && inval_raises && !inval_raise_ok);

  // ===========================================================================
  // Client round robin and priority
  // ===========================================================================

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
        if ((32'(c) == i) && intake_pipe_valid[i]) begin
          client_any  = 1'b1;
          client_pick = XL_CLIENT_W'(i);
        end
      end
    end
  end

  // A scrub that has waited too long goes ahead of every other op, which
  // bounds the sweep pass under any lookup load.
  assign s0_held = pipe_issue_blocked || gen_issue_scrub_due;
  assign take_fill = !s0_held && walk_pipe_fill_valid;
  assign take_raise = !s0_held && !take_fill && raise_pending && raise_pick_ok &&
      !pipe_issue_raise_busy;
  assign take_inval = !s0_held && !take_fill && !take_raise && inval_pipe_valid &&
      (!inval_raises || (inval_raise_ok && !pipe_issue_raise_busy));
  assign take_boost = !s0_held && !take_fill && !take_raise && !take_inval && scrub_boost &&
      gen_issue_scrub_ready;
  assign take_replay = !s0_held && !take_fill && !take_raise && !take_inval && !take_boost &&
      s0_replay_credit && walk_pipe_replay_valid;
  assign take_client = !s0_held && !take_fill && !take_raise && !take_inval && !take_boost &&
      !take_replay && s0_credit && client_any;
  assign take_scrub = (!pipe_issue_blocked && gen_issue_scrub_due) || take_boost ||
      (!s0_held && !take_fill && !take_raise && !take_inval && !take_replay && !take_client &&
       gen_issue_scrub_ready);

  assign s0_issue = take_fill || take_raise || take_inval || take_replay || take_client ||
      take_scrub;

  assign pipe_walk_fill_ready = take_fill;
  assign pipe_inval_ready = take_inval;
  assign pipe_walk_replay_ready = take_replay;

  always_comb begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      pipe_intake_take[c] = take_client && (32'(client_pick) == c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_rr_q <= '0;
    end else if (take_client) begin
      client_rr_q <= (client_pick == XL_CLIENT_W'(NUM_XL_CLIENTS - 1)) ? '0 : client_pick + 1'b1;
    end
  end

  // ===========================================================================
  // Operation and set
  // ===========================================================================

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
      client_set[c] =
        set_hash(intake_pipe_req[c].func, intake_pipe_req[c].iova[XL_IOVA_TOP-1:PAGE_SHIFT]);
      client_req[c] = intake_pipe_req[c];
    end
  end

  always_comb begin
    s0_set = '0;
    if (take_scrub) begin
      s0_set = gen_issue_scrub_set;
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

  assign issue_gen_scrub_take = take_scrub;
  assign issue_pipe_valid_s0 = s0_issue;
  assign issue_pipe_op_s0 = s0_op;
  assign issue_tlb_read_s0 = s0_read;

endmodule
