// =============================================================================
// hep_xlate_walk.sv : table walkers, waiters and walk cache
// =============================================================================

module hep_xlate_walk
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  bit PAGE_1G_EN = 1,
  parameter  int WALKERS    = XL_WALKERS,
  parameter  int WALK_CACHE = XL_WALK_CACHE,
  parameter  int WAITERS    = XL_WAITERS,
  localparam int WALKER_W   = $clog2(WALKERS)
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  func_ctrl_t                                           cfg_func_ctrl,
  input  logic           [       NUM_FUNC-1:0]                 regs_walk_enable,
  input  logic           [       NUM_FUNC-1:0][XL_LEVEL_W-1:0] regs_walk_levels,
  input  logic           [       NUM_FUNC-1:0][  XL_PPN_W-1:0] regs_walk_root,
  input  logic           [XL_WALKER_CNT_W-1:0]                 regs_walk_cap,
  input  logic                                                 pipe_walk_miss_valid_s3,
  input  replay_t                                              pipe_walk_miss_s3,
  output logic           [XL_WAITER_CNT_W-1:0]                 walk_pipe_waiters_free,
  output logic                                                 walk_pipe_replay_valid,
  output replay_t                                              walk_pipe_replay,
  input  logic                                                 pipe_walk_replay_ready,
  output logic                                                 walk_pipe_fill_valid,
  output fill_t                                                walk_pipe_fill,
  input  logic                                                 pipe_walk_fill_ready,
  input  logic                                                 pipe_walk_fill_done_s2,
  input  logic           [       WALKER_W-1:0]                 pipe_walk_fill_walker_s2,
  output logic           [        WALKERS-1:0]                 walk_pipe_drop,
  output logic           [        WALKERS-1:0]                 walk_pipe_stale,
  input  logic           [         FUNC_W-1:0]                 pipe_walk_kill_func_s1,
  input  logic           [     XL_BOUND_W-1:0]                 pipe_walk_kill_first_s1,
  input  logic           [     XL_BOUND_W-1:0]                 pipe_walk_kill_limit_s1,
  input  logic                                                 pipe_walk_kill_valid_s2,
  input  kill_t                                                pipe_walk_kill_s2,
  output logic                                                 xlate_cpl_alloc_valid,
  output tag_alloc_req_t                                       xlate_cpl_alloc,
  input  logic                                                 cpl_xlate_alloc_ready,
  input  logic           [          TAG_W-1:0]                 cpl_xlate_alloc_tag,
  input  logic                                                 cpl_xlate_done_valid,
  input  read_done_t                                           cpl_xlate_done,
  output logic                                                 xlate_cpl_release_valid,
  output logic           [          TAG_W-1:0]                 xlate_cpl_release_tag,
  output logic                                                 walk_read_valid,
  output egress_req_t                                          walk_read,
  input  logic                                                 walk_read_ready,
  output logic           [       NUM_FUNC-1:0]                 walk_busy
);

  typedef enum logic [2:0] {
    W_IDLE      = 3'd0,
    W_START     = 3'd1,
    W_ALLOC     = 3'd2,
    W_ISSUE     = 3'd3,
    W_WAIT      = 3'd4,
    W_FILL      = 3'd5,
    W_FILL_WAIT = 3'd6
  } walk_state_e;

  typedef struct packed {
    logic [FUNC_W-1:0]     func;
    logic [XL_VPN_W-1:0]   vpn;
    logic [XL_LEVEL_W-1:0] level;
    logic [XL_PPN_W-1:0]   table_ppn;
    logic [TAG_W-1:0]      tag;
    page_size_e            size;
    logic                  read;
    logic                  write;
  } walker_t;

  function automatic logic [PT_INDEX_W-1:0] level_index(logic [XL_VPN_W-1:0] vpn,
                                                        logic [XL_LEVEL_W-1:0] level);
    case (level)
      2'd3:    return vpn[3*PT_INDEX_W-1:2*PT_INDEX_W];
      2'd2:    return vpn[2*PT_INDEX_W-1:PT_INDEX_W];
      default: return vpn[PT_INDEX_W-1:0];
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  walk_state_e                 walk_state_q  [WALKERS];
  walker_t                     walker_q      [WALKERS];
  logic          [WALKERS-1:0] restart_q;
  logic          [WALKERS-1:0] stale_q;
  logic          [WALKERS-1:0] abort_q;

  // Per-walker events of this cycle
  logic          [WALKERS-1:0] deliver;
  xlate_status_e               deliver_status[WALKERS];
  logic          [WALKERS-1:0] kill_restart;
  logic          [WALKERS-1:0] kill_stale;
  logic          [WALKERS-1:0] abort_now;

  assign walk_pipe_drop  = restart_q | abort_q;
  assign walk_pipe_stale = stale_q;

  // ===========================================================================
  // Quiesce and reset of each walker's function
  // ===========================================================================

  // The flag of each walker's function is registered, so walkers see a
  // quiesce or reset one cycle after the rest of the unit. A walk starts only
  // for a function whose flag is clear, so a started walker takes a clear
  // flag in the same edge.
  logic [NUM_FUNC-1:0] func_blocked;
  logic [ WALKERS-1:0] walker_blocked_q;
  logic                attach_start;
  logic [WALKER_W-1:0] attach_idle_id;
  logic [  FUNC_W-1:0] attach_func;
  logic [XL_VPN_W-1:0] attach_vpn;

  assign func_blocked = cfg_func_ctrl.quiesce_req | cfg_func_ctrl.reset_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_blocked_q <= '0;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        if (attach_start && (attach_idle_id == WALKER_W'(w))) begin
          walker_blocked_q[w] <= 1'b0;
        end else begin
          walker_blocked_q[w] <= flag_of(func_blocked, walker_q[w].func);
        end
      end
    end
  end

  // Walkers of closed functions or without Bus Master Enable
  //
  // The start stage checks a walk's first level. A walker reaches W_ALLOC at
  // least two cycles after its attach, so the flag cleared at the attach is
  // correct again before it is used.
  logic [NUM_FUNC-1:0] func_no_master;
  logic [ WALKERS-1:0] walker_no_master_q;

  assign func_no_master = ~cfg_func_ctrl.enable | ~cfg_func_ctrl.bus_master;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_no_master_q <= '0;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        if (attach_start && (attach_idle_id == WALKER_W'(w))) begin
          walker_no_master_q[w] <= 1'b0;
        end else begin
          walker_no_master_q[w] <= flag_of(func_no_master, walker_q[w].func);
        end
      end
    end
  end

  // ===========================================================================
  // Invalidation effects on walkers
  // ===========================================================================

  // A walk whose page lies in the range restarts with fresh reads. Other
  // walks of the function finish, but cache nothing more and fill 4 KB only.
  //
  // The function and range compares are made while the command is in S1,
  // and registered: one for each walker's page, and one for each of the two
  // pages that a walk started in that edge can take, from the attach stage
  // or from the prefetch queue. In S2 a walker that has just left idle takes
  // the result of its start's page. The start decision reaches one flop
  // only, so that the compares stay off it.
  logic                attach_from_stage;
  logic [  FUNC_W-1:0] attach_stage_func;
  logic [XL_VPN_W-1:0] attach_stage_vpn;
  logic [  FUNC_W-1:0] attach_queue_func;
  logic [XL_VPN_W-1:0] attach_queue_vpn;
  logic [ WALKERS-1:0] kill_idle_q;
  logic [ WALKERS-1:0] kill_covered_q;
  logic [ WALKERS-1:0] kill_func_match_q;
  logic                kill_from_stage_q;
  logic                kill_stage_covered_q;
  logic                kill_stage_func_match_q;
  logic                kill_queue_covered_q;
  logic                kill_queue_func_match_q;

  function automatic logic page_in_range(logic [XL_VPN_W-1:0] vpn, logic [XL_BOUND_W-1:0] first,
                                         logic [XL_BOUND_W-1:0] limit);
    logic [XL_BOUND_W-1:0] page;
    page = {1'b0, vpn};
    return (page >= first) && (page < limit);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_idle_q <= '1;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        kill_idle_q[w] <= walk_state_q[w] == W_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WALKERS; w++) begin
      kill_covered_q[w] <= page_in_range(
        walker_q[w].vpn, pipe_walk_kill_first_s1, pipe_walk_kill_limit_s1
      );
      kill_func_match_q[w] <= walker_q[w].func == pipe_walk_kill_func_s1;
    end
    kill_from_stage_q <= attach_from_stage;
    kill_stage_covered_q <= page_in_range(
      attach_stage_vpn, pipe_walk_kill_first_s1, pipe_walk_kill_limit_s1
    );
    kill_stage_func_match_q <= attach_stage_func == pipe_walk_kill_func_s1;
    kill_queue_covered_q <= page_in_range(
      attach_queue_vpn, pipe_walk_kill_first_s1, pipe_walk_kill_limit_s1
    );
    kill_queue_func_match_q <= attach_queue_func == pipe_walk_kill_func_s1;
  end

  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      logic started;
      logic func_match;
      logic active;
      logic covered;
      started = kill_idle_q[w] && (walk_state_q[w] != W_IDLE);
      if (started) begin
        func_match = kill_from_stage_q ? kill_stage_func_match_q : kill_queue_func_match_q;
        covered    = kill_from_stage_q ? kill_stage_covered_q : kill_queue_covered_q;
      end else begin
        func_match = kill_func_match_q[w];
        covered    = kill_covered_q[w];
      end
      active          = (walk_state_q[w] != W_IDLE) && func_match;
      kill_restart[w] = pipe_walk_kill_valid_s2 && active && covered;
      kill_stale[w]   = pipe_walk_kill_valid_s2 && active && !covered;
      abort_now[w]    = (walk_state_q[w] != W_IDLE) && !abort_q[w] && walker_blocked_q[w];
    end
  end

  // ===========================================================================
  // Waiters
  // ===========================================================================

  // Walk results reach the waiters through a register
  logic          [WALKERS-1:0] deliver_q;
  xlate_status_e               deliver_status_q[WALKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_q <= '0;
    end else begin
      deliver_q <= deliver;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WALKERS; w++) begin
      if (deliver[w]) begin
        deliver_status_q[w] <= deliver_status[w];
      end
    end
  end

  logic [NUM_FUNC-1:0]               waiters_busy;
  logic [ WALKERS-1:0]               walker_merge_ok;
  logic [ WALKERS-1:0]               walker_idle;
  logic [ WALKERS-1:0][  FUNC_W-1:0] walker_func;
  logic [ WALKERS-1:0][XL_VPN_W-1:0] walker_vpn;
  logic [NUM_FUNC-1:0]               func_capped;

  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      walker_merge_ok[w] = (walk_state_q[w] != W_IDLE) && !abort_q[w];
      walker_idle[w]     = walk_state_q[w] == W_IDLE;
      walker_func[w]     = walker_q[w].func;
      walker_vpn[w]      = walker_q[w].vpn;
    end
  end

  hep_xlate_waiters #(
    .WALKERS(WALKERS),
    .WAITERS(WAITERS)
  ) u_waiters (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_func_ctrl          (cfg_func_ctrl),
    .pipe_walk_miss_valid_s3(pipe_walk_miss_valid_s3),
    .pipe_walk_miss_s3      (pipe_walk_miss_s3),
    .walk_pipe_waiters_free (walk_pipe_waiters_free),
    .walk_pipe_replay_valid (walk_pipe_replay_valid),
    .walk_pipe_replay       (walk_pipe_replay),
    .pipe_walk_replay_ready (pipe_walk_replay_ready),
    .walk_waiters_merge_ok  (walker_merge_ok),
    .walk_waiters_idle      (walker_idle),
    .walk_waiters_func      (walker_func),
    .walk_waiters_vpn       (walker_vpn),
    .walk_waiters_deliver   (deliver_q),
    .walk_waiters_status    (deliver_status_q),
    .walk_waiters_capped    (func_capped),
    .waiters_walk_start     (attach_start),
    .waiters_walk_start_id  (attach_idle_id),
    .waiters_walk_func      (attach_func),
    .waiters_walk_vpn       (attach_vpn),
    .waiters_walk_attach    (attach_from_stage),
    .waiters_attach_func    (attach_stage_func),
    .waiters_attach_vpn     (attach_stage_vpn),
    .waiters_queue_func     (attach_queue_func),
    .waiters_queue_vpn      (attach_queue_vpn),
    .waiters_walk_busy      (waiters_busy)
  );

  // ===========================================================================
  // Walk start: settings and walk-cache probe
  // ===========================================================================

  logic                      start_b_valid_q;
  logic [      WALKER_W-1:0] start_b_id_q;
  logic [    XL_LEVEL_W-1:0] start_levels;
  logic [      XL_PPN_W-1:0] start_root;
  logic                      start_disabled;
  logic                      start_range;
  logic                      start_use2;
  logic                      start_use3;
  logic                      start_leaf;
  logic                      start_read;
  logic                      start_write;
  logic [      XL_PPN_W-1:0] start_ppn;
  logic [       WALKERS-1:0] walker_starting;
  logic                      wc_insert;
  logic [        FUNC_W-1:0] done_walker_func;
  logic [XL_WC_PREFIX_W-1:0] done_walker_region;
  logic [    XL_LEVEL_W-1:0] done_walker_level;
  logic [              63:0] done_entry;

  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      walker_starting[w] = walk_state_q[w] == W_START;
    end
  end

  hep_xlate_walk_start #(
    .WALKERS   (WALKERS),
    .WALK_CACHE(WALK_CACHE)
  ) u_start (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cfg_func_ctrl            (cfg_func_ctrl),
    .regs_walk_enable         (regs_walk_enable),
    .regs_walk_levels         (regs_walk_levels),
    .regs_walk_root           (regs_walk_root),
    .walk_start_waiting       (walker_starting),
    .walk_start_func          (walker_func),
    .walk_start_vpn           (walker_vpn),
    .start_walk_valid_b       (start_b_valid_q),
    .start_walk_id_b          (start_b_id_q),
    .start_walk_levels_b      (start_levels),
    .start_walk_root_b        (start_root),
    .start_walk_disabled_b    (start_disabled),
    .start_walk_range_b       (start_range),
    .start_walk_use2_b        (start_use2),
    .start_walk_use3_b        (start_use3),
    .start_walk_leaf_b        (start_leaf),
    .start_walk_read_b        (start_read),
    .start_walk_write_b       (start_write),
    .start_walk_ppn_b         (start_ppn),
    .walk_cache_insert        (wc_insert),
    .walk_cache_insert_func   (done_walker_func),
    .walk_cache_insert_level2 (done_walker_level == 2'd2),
    .walk_cache_insert_region (done_walker_region),
    .walk_cache_insert_entry  (done_entry),
    .walk_cache_kill          (pipe_walk_kill_valid_s2),
    .walk_cache_kill_func     (pipe_walk_kill_s2.func),
    .walk_cache_kill_page_only(pipe_walk_kill_s2.page_only),
    .walk_cache_kill_region   (pipe_walk_kill_s2.vpn[XL_VPN_W-1:PT_INDEX_W])
  );

  // ===========================================================================
  // Tag allocation and table reads
  // ===========================================================================

  logic                alloc_busy_q;
  logic [WALKER_W-1:0] alloc_id_q;
  logic [WALKER_W-1:0] alloc_ptr_q;
  logic                alloc_pick;
  logic [WALKER_W-1:0] alloc_pick_id;
  logic                alloc_grant;
  logic                alloc_cancel;

  logic                read_busy_q;
  logic [WALKER_W-1:0] read_id_q;
  logic [WALKER_W-1:0] read_ptr_q;
  logic                read_pick;
  logic [WALKER_W-1:0] read_pick_id;
  logic                read_accept;

  always_comb begin
    alloc_pick    = 1'b0;
    alloc_pick_id = '0;
    read_pick     = 1'b0;
    read_pick_id  = '0;
    for (int k = WALKERS - 1; k >= 0; k--) begin
      logic [WALKER_W-1:0] w;
      w = alloc_ptr_q + WALKER_W'(k);
      if ((walk_state_q[w] == W_ALLOC) && !abort_q[w] && !abort_now[w] && !restart_q[w] &&
          !kill_restart[w] && !walker_no_master_q[w]) begin
        alloc_pick    = 1'b1;
        alloc_pick_id = w;
      end
      w = read_ptr_q + WALKER_W'(k);
      if (walk_state_q[w] == W_ISSUE) begin
        read_pick    = 1'b1;
        read_pick_id = w;
      end
    end
  end

  // The request is shown from the cycle after its pick, with the function
  // of its walker registered, to keep the walker select off the port
  logic              alloc_shown_q;
  logic [FUNC_W-1:0] alloc_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_shown_q <= 1'b0;
    end else if (alloc_grant) begin
      alloc_shown_q <= 1'b0;
    end else if (alloc_busy_q && !alloc_cancel) begin
      alloc_shown_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_busy_q && !alloc_shown_q) begin
      alloc_func_q <= walker_q[alloc_id_q].func;
    end
  end

  // A pick made on the flag of the cycle before a Bus Master Enable clear is
  // dropped before its request is shown. A shown request is held until its
  // grant, and the read of that tag is presented for egress to withdraw.
  assign alloc_cancel = alloc_busy_q && !alloc_shown_q && walker_no_master_q[alloc_id_q];
  assign alloc_grant  = alloc_shown_q && cpl_xlate_alloc_ready;
  assign read_accept = read_busy_q && walk_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_busy_q <= 1'b0;
      alloc_id_q   <= '0;
      alloc_ptr_q  <= '0;
      read_busy_q  <= 1'b0;
      read_id_q    <= '0;
      read_ptr_q   <= '0;
    end else begin
      // The pointer moves past a pick from its registered id, which keeps the
      // same-cycle kills of the pick off the pointer
      if (!alloc_busy_q) begin
        alloc_busy_q <= alloc_pick;
        alloc_id_q   <= alloc_pick_id;
      end else begin
        alloc_ptr_q <= alloc_id_q + 1'b1;
        if (alloc_grant || alloc_cancel) begin
          alloc_busy_q <= 1'b0;
        end
      end
      if (!read_busy_q) begin
        read_busy_q <= read_pick;
        read_id_q   <= read_pick_id;
        if (read_pick) begin
          read_ptr_q <= read_pick_id + 1'b1;
        end
      end else if (read_accept) begin
        read_busy_q <= 1'b0;
      end
    end
  end

  // The read leaves from a register loaded at the pick, because a walker's
  // fields do not change in W_ISSUE
  egress_req_t read_next;
  egress_req_t read_q;

  always_comb begin
    read_next = '0;
    read_next.kind = EG_MEM_RD;
    read_next.func = walker_q[read_pick_id].func;
    read_next.tag = walker_q[read_pick_id].tag;
    read_next.addr = ADDR_W'({
      walker_q[read_pick_id].table_ppn,
      level_index(walker_q[read_pick_id].vpn, walker_q[read_pick_id].level),
      3'b000
    });
    read_next.byte_count = BYTE_COUNT_W'(8);
  end

  always_ff @(posedge clk) begin
    if (!read_busy_q && read_pick) begin
      read_q <= read_next;
    end
  end

  assign xlate_cpl_alloc_valid = alloc_shown_q;
  assign xlate_cpl_alloc       = '{func: alloc_func_q, lines: READ_LINES_W'(1), reserved: 1'b0};
  assign walk_read_valid       = read_busy_q;
  assign walk_read             = read_q;

  // ===========================================================================
  // Completions
  // ===========================================================================

  logic                      done_valid_q;
  read_done_t                done_q;
  logic       [ WALKERS-1:0] done_hit_q;
  logic                      done_match;
  logic       [WALKER_W-1:0] done_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= cpl_xlate_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_xlate_done_valid) begin
      done_q <= cpl_xlate_done;
    end
  end

  // Every done event frees its tag in the next cycle
  assign xlate_cpl_release_valid = done_valid_q;
  assign xlate_cpl_release_tag   = done_q.tag;

  // Tags are compared as the done event arrives. The walker that waits on
  // the tag stays in W_WAIT until this event, so the match still holds when
  // the event is used a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_hit_q <= '0;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        done_hit_q[w] <= cpl_xlate_done_valid && (walk_state_q[w] == W_WAIT) &&
            (walker_q[w].tag == cpl_xlate_done.tag);
      end
    end
  end

  always_comb begin
    done_id = '0;
    for (int w = 0; w < WALKERS; w++) begin
      done_id = done_id | (done_hit_q[w] ? WALKER_W'(w) : '0);
    end
  end

  assign done_match = done_hit_q != '0;

  // Table entry of the finished read
  logic done_present;
  logic done_leaf;
  logic done_restart;
  logic done_stale;
  logic done_withdrawn;

  assign done_walker_func = walker_q[done_id].func;
  assign done_walker_region = walker_q[done_id].vpn[XL_VPN_W-1:PT_INDEX_W];
  assign done_walker_level = walker_q[done_id].level;
  assign done_entry = done_q.first_qword;
  assign done_present = done_entry[PTE_PRESENT] &&
      !((done_walker_level == 2'd3) && done_entry[PTE_LEAF] && !PAGE_1G_EN);
  assign done_leaf = (done_walker_level == 2'd1) || done_entry[PTE_LEAF];
  assign done_restart = restart_q[done_id] || kill_restart[done_id];
  assign done_stale = stale_q[done_id] || kill_stale[done_id];
  assign done_withdrawn = done_q.status == RD_WITHDRAWN;

  assign wc_insert = done_valid_q && done_match && !abort_q[done_id] && !abort_now[done_id] &&
      !done_restart && !done_stale && (done_q.status == RD_OK) && done_present &&
      (done_walker_level != 2'd1);

  // ===========================================================================
  // Fill requests
  // ===========================================================================

  logic                fill_busy_q;
  logic [WALKER_W-1:0] fill_id_q;
  logic [WALKER_W-1:0] fill_ptr_q;
  logic                fill_pick;
  logic [WALKER_W-1:0] fill_pick_id;
  logic                fill_accept;

  always_comb begin
    fill_pick    = 1'b0;
    fill_pick_id = '0;
    for (int k = WALKERS - 1; k >= 0; k--) begin
      logic [WALKER_W-1:0] w;
      w = fill_ptr_q + WALKER_W'(k);
      if ((walk_state_q[w] == W_FILL) && !restart_q[w] && !kill_restart[w] && !abort_q[w] &&
          !abort_now[w]) begin
        fill_pick    = 1'b1;
        fill_pick_id = w;
      end
    end
  end

  assign fill_accept = fill_busy_q && pipe_walk_fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b0;
      fill_id_q   <= '0;
      fill_ptr_q  <= '0;
    end else if (!fill_busy_q) begin
      fill_busy_q <= fill_pick;
      fill_id_q   <= fill_pick_id;
    end else begin
      fill_ptr_q <= fill_id_q + 1'b1;
      if (fill_accept) begin
        fill_busy_q <= 1'b0;
      end
    end
  end

  assign walk_pipe_fill_valid = fill_busy_q;
  assign walk_pipe_fill = '{
      walker: XL_WALKER_W'(fill_id_q),
      func: walker_q[fill_id_q].func,
      vpn: walker_q[fill_id_q].vpn,
      size: walker_q[fill_id_q].size,
      read: walker_q[fill_id_q].read,
      write: walker_q[fill_id_q].write,
      ppn: walker_q[fill_id_q].table_ppn
    };

  // ===========================================================================
  // Walkers
  // ===========================================================================

  // A walker refused its next level for Bus Master Enable ends with the fault
  // of VF disabled. A walker aborted by a reset of its function delivered at
  // the abort and is not refused as well.
  logic [WALKERS-1:0] refuse;

  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      refuse[w] = (walk_state_q[w] == W_ALLOC) && walker_no_master_q[w] &&
          !(alloc_busy_q && (alloc_id_q == WALKER_W'(w))) && !restart_q[w] && !kill_restart[w] &&
          !abort_q[w] && !abort_now[w];
    end
  end

  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      deliver[w]        = 1'b0;
      deliver_status[w] = XL_VF_DISABLED;
      if (abort_now[w]) begin
        deliver[w] = 1'b1;
      end else if (abort_q[w]) begin
        deliver[w] = 1'b0;
      end else if (start_b_valid_q && (start_b_id_q == WALKER_W'(w)) &&
                   (walk_state_q[w] == W_START) && !restart_q[w]) begin
        deliver[w]        = start_disabled || start_range;
        deliver_status[w] = start_disabled ? XL_VF_DISABLED : XL_OUT_OF_RANGE;
      end else if (refuse[w]) begin
        deliver[w] = 1'b1;
      end else if (done_hit_q[w] && (!done_restart || done_withdrawn)) begin
        // A read withdrawn at egress ends the walk as VF disabled, also when
        // Bus Master Enable is set again before its done or a command has
        // restarted the walk. A read that left and failed is a read error.
        deliver[w]        = (done_q.status != RD_OK) || !done_present;
        deliver_status[w] = (done_q.status == RD_OK) ? XL_NOT_PRESENT :
                            done_withdrawn           ? XL_VF_DISABLED : XL_READ_ERROR;
      end else if (pipe_walk_fill_done_s2 && (pipe_walk_fill_walker_s2 == WALKER_W'(w)) &&
                   (walk_state_q[w] == W_FILL_WAIT) && !restart_q[w]) begin
        deliver[w]        = 1'b1;
        deliver_status[w] = XL_OK;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WALKERS; w++) begin
        walk_state_q[w] <= W_IDLE;
      end
      restart_q <= '0;
      stale_q   <= '0;
      abort_q   <= '0;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        logic is_start;
        logic is_done;
        logic is_fill_done;
        logic is_new;
        is_new       = attach_start && (attach_idle_id == WALKER_W'(w));
        is_start     = start_b_valid_q && (start_b_id_q == WALKER_W'(w));
        is_done      = done_hit_q[w];
        is_fill_done = pipe_walk_fill_done_s2 && (pipe_walk_fill_walker_s2 == WALKER_W'(w));

        // Flags
        if (is_new) begin
          restart_q[w] <= 1'b0;
          stale_q[w]   <= 1'b0;
          abort_q[w]   <= 1'b0;
        end else begin
          if (kill_restart[w]) restart_q[w] <= 1'b1;
          if (kill_stale[w]) stale_q[w] <= 1'b1;
          if (abort_now[w]) abort_q[w] <= 1'b1;
        end

        case (walk_state_q[w])
          W_IDLE: begin
            if (is_new) begin
              walk_state_q[w] <= W_START;
            end
          end

          W_START: begin
            if (abort_q[w] || abort_now[w]) begin
              walk_state_q[w] <= W_IDLE;
            end else if (is_start && restart_q[w]) begin
              // The probe may have read entries that a command has killed
              restart_q[w] <= kill_restart[w];
              stale_q[w]   <= kill_stale[w];
            end else if (is_start && deliver[w]) begin
              walk_state_q[w] <= W_IDLE;
            end else if (is_start && !kill_restart[w]) begin
              walk_state_q[w] <= ((start_use2 || start_use3) && start_leaf) ? W_FILL : W_ALLOC;
            end
          end

          W_ALLOC: begin
            if (alloc_grant && (alloc_id_q == WALKER_W'(w))) begin
              walk_state_q[w] <= W_ISSUE;
            end else if (!(alloc_busy_q && (alloc_id_q == WALKER_W'(w)))) begin
              if (abort_q[w] || abort_now[w]) begin
                walk_state_q[w] <= W_IDLE;
              end else if (restart_q[w] || kill_restart[w]) begin
                walk_state_q[w] <= W_START;
                restart_q[w]    <= 1'b0;
                stale_q[w]      <= 1'b0;
              end else if (refuse[w]) begin
                walk_state_q[w] <= W_IDLE;
              end
            end
          end

          W_ISSUE: begin
            if (read_accept && (read_id_q == WALKER_W'(w))) begin
              walk_state_q[w] <= W_WAIT;
            end
          end

          W_WAIT: begin
            if (is_done) begin
              if (abort_q[w] || abort_now[w]) begin
                walk_state_q[w] <= W_IDLE;
              end else if (done_restart && !done_withdrawn) begin
                walk_state_q[w] <= W_START;
                restart_q[w]    <= 1'b0;
                stale_q[w]      <= 1'b0;
              end else if (deliver[w]) begin
                walk_state_q[w] <= W_IDLE;
              end else if (done_leaf) begin
                walk_state_q[w] <= W_FILL;
              end else begin
                walk_state_q[w] <= W_ALLOC;
              end
            end
          end

          W_FILL: begin
            if (fill_accept && (fill_id_q == WALKER_W'(w))) begin
              walk_state_q[w] <= W_FILL_WAIT;
            end else if (!(fill_busy_q && (fill_id_q == WALKER_W'(w)))) begin
              if (abort_q[w] || abort_now[w]) begin
                walk_state_q[w] <= W_IDLE;
              end else if (restart_q[w] || kill_restart[w]) begin
                walk_state_q[w] <= W_START;
                restart_q[w]    <= 1'b0;
                stale_q[w]      <= 1'b0;
              end
            end
          end

          W_FILL_WAIT: begin
            if (is_fill_done) begin
              if (abort_q[w]) begin
                walk_state_q[w] <= W_IDLE;
              end else if (restart_q[w]) begin
                walk_state_q[w] <= W_START;
                restart_q[w]    <= kill_restart[w];
                stale_q[w]      <= 1'b0;
              end else begin
                walk_state_q[w] <= W_IDLE;
              end
            end
          end

          default: walk_state_q[w] <= W_IDLE;
        endcase
      end
    end
  end

  // Walker datapath. A walker is started only from W_IDLE, so the page of a
  // new walk and the table fields below are never written in one edge.
  always_ff @(posedge clk) begin
    for (int w = 0; w < WALKERS; w++) begin
      if (attach_start && (attach_idle_id == WALKER_W'(w))) begin
        walker_q[w].func <= attach_func;
        walker_q[w].vpn  <= attach_vpn;
      end

      if (start_b_valid_q && (start_b_id_q == WALKER_W'(w)) && (walk_state_q[w] == W_START)) begin
        if (start_use2 || start_use3) begin
          walker_q[w].level     <= start_use2 ? 2'd1 : 2'd2;
          walker_q[w].table_ppn <= start_ppn;
          walker_q[w].size      <= start_use2 ? PAGE_2M : PAGE_1G;
          walker_q[w].read      <= start_read;
          walker_q[w].write     <= start_write;
        end else begin
          walker_q[w].level     <= start_levels;
          walker_q[w].table_ppn <= start_root;
        end
      end else if (alloc_grant && (alloc_id_q == WALKER_W'(w))) begin
        walker_q[w].tag <= cpl_xlate_alloc_tag;
      end else if (done_hit_q[w]) begin
        walker_q[w].level     <= done_walker_level - 1'b1;
        walker_q[w].table_ppn <= done_entry[PHYS_ADDR_W-1:PAGE_SHIFT];
        walker_q[w].size      <= page_size_e'(done_walker_level - 1'b1);
        walker_q[w].read      <= done_entry[PTE_READ];
        walker_q[w].write     <= done_entry[PTE_WRITE];
      end
    end
  end

  // ===========================================================================
  // Walkers in use by each function
  // ===========================================================================

  // A function holds at most the cap register's count of walkers, so that
  // functions whose table reads stall leave walkers to the others. The flags
  // are registered from the walker states, which do not yet show the walk
  // started in the previous cycle, so that start is added here. A walker
  // counts until it is idle again.
  //
  // The cap is copied next to the counters with the cap less one and a flag
  // for a cap of every walker, so that the compares start from flops. A cap
  // of every walker never binds and keeps the flags clear.
  logic [XL_WALKER_CNT_W-1:0] cap_q;
  logic [XL_WALKER_CNT_W-1:0] cap_less_one_q;
  logic                       cap_all_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q          <= XL_WALKER_CNT_W'(WALKERS);
      cap_less_one_q <= XL_WALKER_CNT_W'(WALKERS - 1);
      cap_all_q      <= 1'b1;
    end else begin
      cap_q          <= regs_walk_cap;
      cap_less_one_q <= regs_walk_cap - 1'b1;
      cap_all_q      <= regs_walk_cap >= XL_WALKER_CNT_W'(WALKERS);
    end
  end

  logic [NUM_FUNC-1:0] func_at_cap_q;
  logic [NUM_FUNC-1:0] func_near_cap_q;
  logic                last_start_q;
  logic [  FUNC_W-1:0] last_start_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_at_cap_q     <= '0;
      func_near_cap_q   <= '0;
      last_start_q      <= 1'b0;
      last_start_func_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        logic [        WALKERS-1:0] uses;
        logic [XL_WALKER_CNT_W-1:0] count;
        for (int w = 0; w < WALKERS; w++) begin
          uses[w] = (walk_state_q[w] != W_IDLE) && (32'(walker_q[w].func) == f);
        end
        count = XL_WALKER_CNT_W'($countones(uses));
        func_at_cap_q[f]   <= !cap_all_q && (count >= cap_q);
        func_near_cap_q[f] <= !cap_all_q && (count >= cap_less_one_q);
      end
      last_start_q      <= attach_start;
      last_start_func_q <= attach_func;
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_capped[f] = func_at_cap_q[f] ||
          (func_near_cap_q[f] && last_start_q && (32'(last_start_func_q) == f));
    end
  end

  // ===========================================================================
  // Functions with walk work that must finish before a quiesce ack
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        logic busy;
        busy = waiters_busy[f];
        for (int w = 0; w < WALKERS; w++) begin
          if ((32'(walker_q[w].func) == f) && (walk_state_q[w] != W_IDLE) &&
              (walk_state_q[w] != W_WAIT)) begin
            busy = 1'b1;
          end
        end
        walk_busy[f] <= busy;
      end
    end
  end

endmodule
