// =============================================================================
// hep_xlate_waiters.sv : missed lookups waiting on walks
// =============================================================================

module hep_xlate_waiters
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  int PREFETCH_DEPTH = XL_PREFETCH_DEPTH,
  parameter  int WALKERS        = XL_WALKERS,
  parameter  int WAITERS        = XL_WAITERS,
  localparam int WALKER_W       = $clog2(WALKERS),
  localparam int WAITER_W       = $clog2(WAITERS)
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  input  func_ctrl_t                                        cfg_func_ctrl,
  input  logic                                              pipe_walk_miss_valid_s3,
  input  replay_t                                           pipe_walk_miss_s3,
  output logic          [XL_WAITER_CNT_W-1:0]               walk_pipe_waiters_free,
  output logic                                              walk_pipe_replay_valid,
  output replay_t                                           walk_pipe_replay,
  input  logic                                              pipe_walk_replay_ready,
  input  logic          [        WALKERS-1:0]               walk_waiters_merge_ok,
  input  logic          [        WALKERS-1:0]               walk_waiters_idle,
  input  logic          [        WALKERS-1:0][  FUNC_W-1:0] walk_waiters_func,
  input  logic          [        WALKERS-1:0][XL_VPN_W-1:0] walk_waiters_vpn,
  input  logic          [        WALKERS-1:0]               walk_waiters_deliver,
  input  xlate_status_e                                     walk_waiters_status    [WALKERS],
  input  logic          [       NUM_FUNC-1:0]               walk_waiters_capped,
  output logic                                              waiters_walk_start,
  output logic          [       WALKER_W-1:0]               waiters_walk_start_id,
  output logic          [         FUNC_W-1:0]               waiters_walk_func,
  output logic          [       XL_VPN_W-1:0]               waiters_walk_vpn,
  output logic                                              waiters_walk_attach,
  output logic          [         FUNC_W-1:0]               waiters_attach_func,
  output logic          [       XL_VPN_W-1:0]               waiters_attach_vpn,
  output logic          [         FUNC_W-1:0]               waiters_queue_func,
  output logic          [       XL_VPN_W-1:0]               waiters_queue_vpn,
  output logic          [       NUM_FUNC-1:0]               waiters_walk_busy
);

  typedef enum logic [1:0] {
    WT_FREE  = 2'd0,
    WT_NEW   = 2'd1,
    WT_WAIT  = 2'd2,
    WT_READY = 2'd3
  } waiter_state_e;

  waiter_state_e                       waiter_state_q [WAITERS];
  replay_t                             waiter_q       [WAITERS];
  logic          [       WALKER_W-1:0] waiter_walker_q[WAITERS];
  logic          [XL_WAITER_CNT_W-1:0] waiters_free_q;

  // ===========================================================================
  // Waiter allocation
  // ===========================================================================

  logic                                miss_alloc;
  logic          [       WAITER_W-1:0] miss_slot;

  always_comb begin
    miss_slot = '0;
    for (int i = WAITERS - 1; i >= 0; i--) begin
      if (waiter_state_q[i] == WT_FREE) begin
        miss_slot = WAITER_W'(i);
      end
    end
  end

  assign miss_alloc = pipe_walk_miss_valid_s3;

  // ===========================================================================
  // Attach: merge onto a walk of the same page or start a walker
  // ===========================================================================

  logic [WAITER_W-1:0] attach_ptr_q;
  logic                attach_b_valid_q;
  logic [WAITER_W-1:0] attach_b_id_q;
  logic                attach_a_valid;
  logic [WAITER_W-1:0] attach_a_id;

  always_comb begin
    attach_a_valid = 1'b0;
    attach_a_id    = '0;
    for (int k = WAITERS - 1; k >= 0; k--) begin
      logic [WAITER_W-1:0] i;
      i = attach_ptr_q + WAITER_W'(k);
      if ((waiter_state_q[i] == WT_NEW) && !(attach_b_valid_q && (attach_b_id_q == i))) begin
        attach_a_valid = 1'b1;
        attach_a_id    = i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attach_ptr_q     <= '0;
      attach_b_valid_q <= 1'b0;
      attach_b_id_q    <= '0;
    end else begin
      attach_b_valid_q <= attach_a_valid;
      attach_b_id_q    <= attach_a_id;
      if (attach_a_valid) begin
        attach_ptr_q <= attach_a_id + 1'b1;
      end
    end
  end

  // A new waiter's request is fixed until stage B moves it on, so stage A
  // reads it ahead and stage B compares flops with the walkers. The request
  // is selected by the same pick as a one-hot, found by prefix ORs from the
  // pointer, so that no mux hangs off the end of the loop above.
  logic [ WAITERS-1:0] attach_wanted;
  logic [ WAITERS-1:0] attach_upper;
  logic [ WAITERS-1:0] attach_first;
  logic [ WAITERS-1:0] attach_onehot;
  logic                attach_a_pin;
  logic [  FUNC_W-1:0] attach_a_func;
  logic [XL_VPN_W-1:0] attach_a_vpn;
  logic                attach_b_pin_q;
  logic [  FUNC_W-1:0] attach_b_func_q;
  logic [XL_VPN_W-1:0] attach_b_vpn_q;

  always_comb begin
    logic [WAITERS-1:0] below;
    for (int i = 0; i < WAITERS; i++) begin
      attach_wanted[i] = (waiter_state_q[i] == WT_NEW) &&
          !(attach_b_valid_q && (attach_b_id_q == WAITER_W'(i)));
      attach_upper[i] = attach_wanted[i] && (WAITER_W'(i) >= attach_ptr_q);
    end
    attach_first = (attach_upper != '0) ? attach_upper : attach_wanted;
    below        = attach_first;
    for (int shift = 1; shift < WAITERS; shift = 2 * shift) begin
      below = below | (below << shift);
    end
    attach_onehot = attach_first & ~(below << 1);
    attach_a_pin  = 1'b0;
    attach_a_func = '0;
    attach_a_vpn  = '0;
    for (int i = 0; i < WAITERS; i++) begin
      attach_a_pin = attach_a_pin | (attach_onehot[i] && waiter_q[i].req.pin);
      attach_a_func = attach_a_func | (attach_onehot[i] ? waiter_q[i].req.func : '0);
      attach_a_vpn  = attach_a_vpn |
          (attach_onehot[i] ? waiter_q[i].req.iova[XL_IOVA_TOP-1:PAGE_SHIFT] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (attach_a_valid) begin
      attach_b_pin_q  <= attach_a_pin;
      attach_b_func_q <= attach_a_func;
      attach_b_vpn_q  <= attach_a_vpn;
    end
  end

  logic                         attach_pin;
  logic          [  FUNC_W-1:0] attach_func;
  logic          [XL_VPN_W-1:0] attach_vpn;
  logic                         attach_blocked;
  logic                         attach_capped;
  logic                         attach_merge;
  logic          [WALKER_W-1:0] attach_merge_id;
  logic                         attach_idle;
  logic          [WALKER_W-1:0] attach_idle_id;
  logic                         attach_start;
  waiter_state_e                attach_next;
  xlate_status_e                attach_status;

  assign attach_pin = attach_b_pin_q;
  assign attach_func = attach_b_func_q;
  assign attach_vpn = attach_b_vpn_q;
  assign attach_blocked = flag_of(
    cfg_func_ctrl.quiesce_req, attach_func
  ) || flag_of(
    cfg_func_ctrl.reset_req, attach_func
  );

  assign attach_capped = flag_of(walk_waiters_capped, attach_func);

  always_comb begin
    attach_merge    = 1'b0;
    attach_merge_id = '0;
    attach_idle     = 1'b0;
    attach_idle_id  = '0;
    for (int w = WALKERS - 1; w >= 0; w--) begin
      if (walk_waiters_merge_ok[w] && (walk_waiters_func[w] == attach_func) &&
          (walk_waiters_vpn[w] == attach_vpn)) begin
        attach_merge    = 1'b1;
        attach_merge_id = WALKER_W'(w);
      end
      if (walk_waiters_idle[w]) begin
        attach_idle    = 1'b1;
        attach_idle_id = WALKER_W'(w);
      end
    end
  end

  logic                attach_queue;
  logic                prefetch_full;
  logic                prefetch_busy;

  // A prefetch may take a free walker only while no pinning lookup waits for
  // one, in stage B or at the head of the queue. The flag is registered and
  // also covers a pinning miss that arrives.
  logic                pin_waiting;
  logic                pin_waiting_q;
  logic [NUM_FUNC-1:0] capped_q;
  logic                cap_drop;

  // Outcome for the waiter in stage B
  always_comb begin
    attach_start  = 1'b0;
    attach_queue  = 1'b0;
    attach_next   = WT_NEW;
    attach_status = XL_OK;
    if (attach_blocked) begin
      attach_next   = attach_pin ? WT_READY : WT_FREE;
      attach_status = XL_VF_DISABLED;
    end else if (attach_merge) begin
      // A walk's result reaches its waiters one cycle after it is given, so
      // a waiter that merges in that cycle still sees it
      attach_next = attach_pin ? WT_WAIT : WT_FREE;
    end else if (attach_pin && attach_idle && !attach_capped) begin
      attach_start = 1'b1;
      attach_next  = WT_WAIT;
    end else if (!attach_pin) begin
      // A prefetch goes behind those already queued, so prefetches start in
      // order, and it leaves a free walker to a waiting pinning lookup. One
      // that finds the queue full, or its function at its walker cap, is
      // dropped.
      attach_start = attach_idle && !attach_capped && !prefetch_busy && !pin_waiting_q && !cap_drop;
      attach_queue = !attach_start && !attach_capped && !prefetch_full;
      attach_next = WT_FREE;
    end
  end

  // ===========================================================================
  // Queued prefetches
  // ===========================================================================

  logic                prefetch_hold;
  logic                prefetch_start;
  logic [WALKER_W-1:0] prefetch_start_id;
  logic [  FUNC_W-1:0] prefetch_func;
  logic [XL_VPN_W-1:0] prefetch_vpn;

  // A pinning lookup whose function is at its walker cap does not hold the
  // prefetches back. The cap flags are registered counts, so in the cycle
  // after a function drops below its cap the prefetches wait as well, until
  // the registered flag below shows that function's pinning lookups again.
  always_comb begin
    pin_waiting = miss_alloc && pipe_walk_miss_s3.req.pin;
    for (int i = 0; i < WAITERS; i++) begin
      if ((waiter_state_q[i] == WT_NEW) && waiter_q[i].req.pin && !flag_of(
          walk_waiters_capped, waiter_q[i].req.func
        )) begin
        pin_waiting = 1'b1;
      end
    end
  end

  assign cap_drop = (capped_q & ~walk_waiters_capped) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capped_q <= '0;
    end else begin
      capped_q <= walk_waiters_capped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_waiting_q <= 1'b0;
    end else begin
      pin_waiting_q <= pin_waiting;
    end
  end

  assign prefetch_hold = pin_waiting_q || cap_drop || (attach_b_valid_q && attach_pin);

  hep_xlate_prefetch #(
    .DEPTH  (PREFETCH_DEPTH),
    .WALKERS(WALKERS)
  ) u_prefetch (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_func_ctrl          (cfg_func_ctrl),
    .waiters_prefetch_push  (attach_b_valid_q && attach_queue),
    .waiters_prefetch_func  (attach_func),
    .waiters_prefetch_vpn   (attach_vpn),
    .waiters_prefetch_hold  (prefetch_hold),
    .waiters_prefetch_capped(walk_waiters_capped),
    .prefetch_waiters_full  (prefetch_full),
    .prefetch_waiters_busy  (prefetch_busy),
    .walk_prefetch_merge_ok (walk_waiters_merge_ok),
    .walk_prefetch_idle     (walk_waiters_idle),
    .walk_prefetch_func     (walk_waiters_func),
    .walk_prefetch_vpn      (walk_waiters_vpn),
    .prefetch_walk_start    (prefetch_start),
    .prefetch_walk_start_id (prefetch_start_id),
    .prefetch_walk_func     (prefetch_func),
    .prefetch_walk_vpn      (prefetch_vpn)
  );

  // ===========================================================================
  // Replay of woken waiters
  // ===========================================================================

  logic                replay_busy_q;
  logic [WAITER_W-1:0] replay_id_q;
  logic [WAITER_W-1:0] replay_ptr_q;
  logic                replay_pick;
  logic [WAITER_W-1:0] replay_pick_id;

  always_comb begin
    replay_pick    = 1'b0;
    replay_pick_id = '0;
    for (int k = WAITERS - 1; k >= 0; k--) begin
      logic [WAITER_W-1:0] i;
      i = replay_ptr_q + WAITER_W'(k);
      if (waiter_state_q[i] == WT_READY) begin
        replay_pick    = 1'b1;
        replay_pick_id = i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_busy_q <= 1'b0;
      replay_id_q   <= '0;
      replay_ptr_q  <= '0;
    end else if (!replay_busy_q) begin
      replay_busy_q <= replay_pick;
      replay_id_q   <= replay_pick_id;
      if (replay_pick) begin
        replay_ptr_q <= replay_pick_id + 1'b1;
      end
    end else if (pipe_walk_replay_ready) begin
      replay_busy_q <= 1'b0;
    end
  end

  assign walk_pipe_replay_valid = replay_busy_q;
  assign walk_pipe_replay       = waiter_q[replay_id_q];

  // ===========================================================================
  // Waiter table
  // ===========================================================================

  logic replay_free;
  logic attach_free;

  assign replay_free = replay_busy_q && pipe_walk_replay_ready;
  assign attach_free = attach_b_valid_q && (attach_next == WT_FREE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WAITERS; i++) begin
        waiter_state_q[i] <= WT_FREE;
      end
      waiters_free_q <= XL_WAITER_CNT_W'(WAITERS);
    end else begin
      for (int i = 0; i < WAITERS; i++) begin
        if (miss_alloc && (miss_slot == WAITER_W'(i))) begin
          waiter_state_q[i] <= WT_NEW;
        end else if (attach_b_valid_q && (attach_b_id_q == WAITER_W'(i))) begin
          waiter_state_q[i] <= attach_next;
        end else if (replay_free && (replay_id_q == WAITER_W'(i))) begin
          waiter_state_q[i] <= WT_FREE;
        end else if ((waiter_state_q[i] == WT_WAIT) && walk_waiters_deliver[waiter_walker_q[i]]) begin
          waiter_state_q[i] <= WT_READY;
        end
      end
      waiters_free_q <= waiters_free_q - XL_WAITER_CNT_W'(miss_alloc) +
          XL_WAITER_CNT_W'(replay_free) + XL_WAITER_CNT_W'(attach_free);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WAITERS; i++) begin
      if (miss_alloc && (miss_slot == WAITER_W'(i))) begin
        waiter_q[i] <= pipe_walk_miss_s3;
      end else if (attach_b_valid_q && (attach_b_id_q == WAITER_W'(i))) begin
        waiter_q[i].status <= attach_status;
        waiter_walker_q[i] <= attach_start ? attach_idle_id : attach_merge_id;
      end else if ((waiter_state_q[i] == WT_WAIT) && walk_waiters_deliver[waiter_walker_q[i]]) begin
        waiter_q[i].status <= walk_waiters_status[waiter_walker_q[i]];
      end
    end
  end

  assign walk_pipe_waiters_free = waiters_free_q;

  // ===========================================================================
  // Walker start and busy functions
  // ===========================================================================

  // Stage B and the queue never start a walker in the same cycle. A pinning
  // lookup in stage B holds the queue, and a prefetch in stage B starts only
  // while the queue is empty.
  logic attach_walk_start;

  assign attach_walk_start     = attach_b_valid_q && attach_start;
  assign waiters_walk_start    = attach_walk_start || prefetch_start;
  assign waiters_walk_start_id = attach_walk_start ? attach_idle_id : prefetch_start_id;
  assign waiters_walk_func     = attach_walk_start ? attach_func : prefetch_func;
  assign waiters_walk_vpn      = attach_walk_start ? attach_vpn : prefetch_vpn;

  // Both candidates of a start, for compares made ahead of the choice
  assign waiters_walk_attach   = attach_walk_start;
  assign waiters_attach_func   = attach_func;
  assign waiters_attach_vpn    = attach_vpn;
  assign waiters_queue_func    = prefetch_func;
  assign waiters_queue_vpn     = prefetch_vpn;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      waiters_walk_busy[f] = miss_alloc && (32'(pipe_walk_miss_s3.req.func) == f);
      for (int i = 0; i < WAITERS; i++) begin
        if ((waiter_state_q[i] != WT_FREE) && (32'(waiter_q[i].req.func) == f)) begin
          waiters_walk_busy[f] = 1'b1;
        end
      end
    end
  end

endmodule
