// =============================================================================
// hep_xlate_walk.sv : table walkers, waiters and walk cache
// =============================================================================

module hep_xlate_walk
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter bit PAGE_1G_EN = 1
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  func_ctrl_t                                           cfg_func_ctrl,
  input  logic           [       NUM_FUNC-1:0]                 regs_walk_enable,
  input  logic           [       NUM_FUNC-1:0][XL_LEVEL_W-1:0] regs_walk_levels,
  input  logic           [       NUM_FUNC-1:0][  XL_PPN_W-1:0] regs_walk_root,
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
  input  logic           [    XL_WALKER_W-1:0]                 pipe_walk_fill_walker_s2,
  output logic           [     XL_WALKERS-1:0]                 walk_pipe_drop,
  output logic           [     XL_WALKERS-1:0]                 walk_pipe_stale,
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

  typedef enum logic [1:0] {
    WT_FREE  = 2'd0,
    WT_NEW   = 2'd1,
    WT_WAIT  = 2'd2,
    WT_READY = 2'd3
  } waiter_state_e;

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

  // Walk-cache entry: a level-3 or level-2 table entry, non-leaf or large leaf
  typedef struct packed {
    logic [FUNC_W-1:0]         func;
    logic                      level2;
    logic [XL_WC_PREFIX_W-1:0] prefix;
    logic                      leaf;
    logic                      read;
    logic                      write;
    logic [XL_PPN_W-1:0]       ppn;
  } walk_entry_t;

  function automatic logic [PT_INDEX_W-1:0] level_index(logic [XL_VPN_W-1:0] vpn,
                                                        logic [XL_LEVEL_W-1:0] level);
    case (level)
      2'd3:    return vpn[3*PT_INDEX_W-1:2*PT_INDEX_W];
      2'd2:    return vpn[2*PT_INDEX_W-1:PT_INDEX_W];
      default: return vpn[PT_INDEX_W-1:0];
    endcase
  endfunction

  // Walk-cache prefix of a page: its 2 MB region, or its 1 GB region in the
  // upper bits. The argument is the page number above the level-1 index.
  function automatic logic [XL_WC_PREFIX_W-1:0] prefix_of(logic [XL_WC_PREFIX_W-1:0] region,
                                                          logic level2);
    return level2 ? region : {region[XL_WC_PREFIX_W-1:PT_INDEX_W], PT_INDEX_W'(0)};
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  waiter_state_e                       waiter_state_q [   XL_WAITERS];
  replay_t                             waiter_q       [   XL_WAITERS];
  logic          [    XL_WALKER_W-1:0] waiter_walker_q[   XL_WAITERS];
  logic          [XL_WAITER_CNT_W-1:0] waiters_free_q;

  walk_state_e                         walk_state_q   [   XL_WALKERS];
  walker_t                             walker_q       [   XL_WALKERS];
  logic          [     XL_WALKERS-1:0] restart_q;
  logic          [     XL_WALKERS-1:0] stale_q;
  logic          [     XL_WALKERS-1:0] abort_q;

  logic          [  XL_WALK_CACHE-1:0] wc_valid_q;
  walk_entry_t                         wc_q           [XL_WALK_CACHE];

  // Per-walker events of this cycle
  logic          [     XL_WALKERS-1:0] deliver;
  xlate_status_e                       deliver_status [   XL_WALKERS];
  logic          [     XL_WALKERS-1:0] kill_restart;
  logic          [     XL_WALKERS-1:0] kill_stale;
  logic          [     XL_WALKERS-1:0] abort_now;

  assign walk_pipe_drop  = restart_q | abort_q;
  assign walk_pipe_stale = stale_q;

  // ===========================================================================
  // Invalidation effects on walkers
  // ===========================================================================

  // A walk whose page lies in the range restarts with fresh reads. Other
  // walks of the function finish, but cache nothing more and fill 4 KB only.
  always_comb begin
    for (int w = 0; w < XL_WALKERS; w++) begin
      logic [XL_BOUND_W-1:0] page;
      logic                  active;
      logic                  covered;
      page = {1'b0, walker_q[w].vpn};
      active = (walk_state_q[w] != W_IDLE) && (walker_q[w].func == pipe_walk_kill_s2.func);
      covered = (page >= pipe_walk_kill_s2.first) && (page < pipe_walk_kill_s2.limit);
      kill_restart[w] = pipe_walk_kill_valid_s2 && active && covered;
      kill_stale[w] = pipe_walk_kill_valid_s2 && active && !covered;
      abort_now[w] = (walk_state_q[w] != W_IDLE) && !abort_q[w] &&
          (cfg_func_ctrl.quiesce_req[walker_q[w].func] ||
           cfg_func_ctrl.reset_req[walker_q[w].func]);
    end
  end

  // ===========================================================================
  // Waiter allocation
  // ===========================================================================

  logic                   miss_alloc;
  logic [XL_WAITER_W-1:0] miss_slot;

  always_comb begin
    miss_slot = '0;
    for (int i = XL_WAITERS - 1; i >= 0; i--) begin
      if (waiter_state_q[i] == WT_FREE) begin
        miss_slot = XL_WAITER_W'(i);
      end
    end
  end

  assign miss_alloc = pipe_walk_miss_valid_s3;

  // ===========================================================================
  // Attach: merge onto a walk of the same page or start a walker
  // ===========================================================================

  logic [XL_WAITER_W-1:0] attach_ptr_q;
  logic                   attach_b_valid_q;
  logic [XL_WAITER_W-1:0] attach_b_id_q;
  logic                   attach_a_valid;
  logic [XL_WAITER_W-1:0] attach_a_id;

  always_comb begin
    attach_a_valid = 1'b0;
    attach_a_id    = '0;
    for (int k = XL_WAITERS - 1; k >= 0; k--) begin
      logic [XL_WAITER_W-1:0] i;
      i = attach_ptr_q + XL_WAITER_W'(k);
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

  logic                            attach_pin;
  logic          [     FUNC_W-1:0] attach_func;
  logic          [   XL_VPN_W-1:0] attach_vpn;
  logic                            attach_blocked;
  logic                            attach_merge;
  logic          [XL_WALKER_W-1:0] attach_merge_id;
  logic                            attach_idle;
  logic          [XL_WALKER_W-1:0] attach_idle_id;
  logic                            attach_start;
  waiter_state_e                   attach_next;
  xlate_status_e                   attach_status;

  assign attach_pin = waiter_q[attach_b_id_q].req.pin;
  assign attach_func = waiter_q[attach_b_id_q].req.func;
  assign attach_vpn = waiter_q[attach_b_id_q].req.iova[XL_IOVA_TOP-1:PAGE_SHIFT];
  assign attach_blocked = cfg_func_ctrl.quiesce_req[attach_func] ||
      cfg_func_ctrl.reset_req[attach_func];

  always_comb begin
    attach_merge    = 1'b0;
    attach_merge_id = '0;
    attach_idle     = 1'b0;
    attach_idle_id  = '0;
    for (int w = XL_WALKERS - 1; w >= 0; w--) begin
      if ((walk_state_q[w] != W_IDLE) && !abort_q[w] && (walker_q[w].func == attach_func) &&
          (walker_q[w].vpn == attach_vpn)) begin
        attach_merge    = 1'b1;
        attach_merge_id = XL_WALKER_W'(w);
      end
      if (walk_state_q[w] == W_IDLE) begin
        attach_idle    = 1'b1;
        attach_idle_id = XL_WALKER_W'(w);
      end
    end
  end

  // Outcome for the waiter in stage B
  always_comb begin
    attach_start  = 1'b0;
    attach_next   = WT_NEW;
    attach_status = XL_OK;
    if (attach_blocked) begin
      attach_next   = attach_pin ? WT_READY : WT_FREE;
      attach_status = XL_VF_DISABLED;
    end else if (attach_merge) begin
      if (deliver[attach_merge_id]) begin
        attach_next   = attach_pin ? WT_READY : WT_FREE;
        attach_status = deliver_status[attach_merge_id];
      end else begin
        attach_next = attach_pin ? WT_WAIT : WT_FREE;
      end
    end else if (attach_idle) begin
      attach_start = 1'b1;
      attach_next  = attach_pin ? WT_WAIT : WT_FREE;
    end else if (!attach_pin) begin
      // Prefetch with every walker busy is dropped
      attach_next = WT_FREE;
    end
  end

  // ===========================================================================
  // Replay of woken waiters
  // ===========================================================================

  logic                   replay_busy_q;
  logic [XL_WAITER_W-1:0] replay_id_q;
  logic [XL_WAITER_W-1:0] replay_ptr_q;
  logic                   replay_pick;
  logic [XL_WAITER_W-1:0] replay_pick_id;

  always_comb begin
    replay_pick    = 1'b0;
    replay_pick_id = '0;
    for (int k = XL_WAITERS - 1; k >= 0; k--) begin
      logic [XL_WAITER_W-1:0] i;
      i = replay_ptr_q + XL_WAITER_W'(k);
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
      for (int i = 0; i < XL_WAITERS; i++) begin
        waiter_state_q[i] <= WT_FREE;
      end
      waiters_free_q <= XL_WAITER_CNT_W'(XL_WAITERS);
    end else begin
      for (int i = 0; i < XL_WAITERS; i++) begin
        if (miss_alloc && (miss_slot == XL_WAITER_W'(i))) begin
          waiter_state_q[i] <= WT_NEW;
        end else if (attach_b_valid_q && (attach_b_id_q == XL_WAITER_W'(i))) begin
          waiter_state_q[i] <= attach_next;
        end else if (replay_free && (replay_id_q == XL_WAITER_W'(i))) begin
          waiter_state_q[i] <= WT_FREE;
        end else if ((waiter_state_q[i] == WT_WAIT) && deliver[waiter_walker_q[i]]) begin
          waiter_state_q[i] <= WT_READY;
        end
      end
      waiters_free_q <= waiters_free_q - XL_WAITER_CNT_W'(miss_alloc) +
          XL_WAITER_CNT_W'(replay_free) + XL_WAITER_CNT_W'(attach_free);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < XL_WAITERS; i++) begin
      if (miss_alloc && (miss_slot == XL_WAITER_W'(i))) begin
        waiter_q[i] <= pipe_walk_miss_s3;
      end else if (attach_b_valid_q && (attach_b_id_q == XL_WAITER_W'(i))) begin
        waiter_q[i].status <= attach_status;
        waiter_walker_q[i] <= attach_start ? attach_idle_id : attach_merge_id;
      end else if ((waiter_state_q[i] == WT_WAIT) && deliver[waiter_walker_q[i]]) begin
        waiter_q[i].status <= deliver_status[waiter_walker_q[i]];
      end
    end
  end

  assign walk_pipe_waiters_free = waiters_free_q;

  // ===========================================================================
  // Walk start: settings and walk-cache probe
  // ===========================================================================

  logic [  XL_WALKER_W-1:0] start_ptr_q;
  logic                     start_a_valid;
  logic [  XL_WALKER_W-1:0] start_a_id;
  logic                     start_b_valid_q;
  logic [  XL_WALKER_W-1:0] start_b_id_q;
  logic [XL_WALK_CACHE-1:0] start_hit2_q;
  logic [XL_WALK_CACHE-1:0] start_hit3_q;

  always_comb begin
    start_a_valid = 1'b0;
    start_a_id    = '0;
    for (int k = XL_WALKERS - 1; k >= 0; k--) begin
      logic [XL_WALKER_W-1:0] w;
      w = start_ptr_q + XL_WALKER_W'(k);
      if ((walk_state_q[w] == W_START) && !(start_b_valid_q && (start_b_id_q == w))) begin
        start_a_valid = 1'b1;
        start_a_id    = w;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ptr_q     <= '0;
      start_b_valid_q <= 1'b0;
      start_b_id_q    <= '0;
    end else begin
      start_b_valid_q <= start_a_valid;
      start_b_id_q    <= start_a_id;
      if (start_a_valid) begin
        start_ptr_q <= start_a_id + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < XL_WALK_CACHE; e++) begin
      start_hit2_q[e] <= wc_valid_q[e] && wc_q[e].level2 &&
          (wc_q[e].func == walker_q[start_a_id].func) &&
          (wc_q[e].prefix == prefix_of(
        walker_q[start_a_id].vpn[XL_VPN_W-1:PT_INDEX_W], 1'b1
      ));
      start_hit3_q[e] <= wc_valid_q[e] && !wc_q[e].level2 &&
          (wc_q[e].func == walker_q[start_a_id].func) &&
          (wc_q[e].prefix == prefix_of(
        walker_q[start_a_id].vpn[XL_VPN_W-1:PT_INDEX_W], 1'b0
      ));
    end
  end

  // Stage B picks the deepest cached entry that the walk's levels allow
  logic [        FUNC_W-1:0] start_func;
  logic [XL_WC_PREFIX_W-1:0] start_region;
  logic [    XL_LEVEL_W-1:0] start_levels;
  logic                      start_use2;
  logic                      start_use3;
  logic [       XL_WC_W-1:0] start_idx2;
  logic [       XL_WC_W-1:0] start_idx3;
  logic                      start_leaf;
  logic                      start_read;
  logic                      start_write;
  logic [      XL_PPN_W-1:0] start_ppn;
  logic [       XL_WC_W-1:0] start_idx;
  logic                      start_disabled;
  logic                      start_range;

  assign start_func   = walker_q[start_b_id_q].func;
  assign start_region = walker_q[start_b_id_q].vpn[XL_VPN_W-1:PT_INDEX_W];
  assign start_levels = regs_walk_levels[start_func];

  // An entry killed or replaced since the probe no longer counts
  logic [XL_WALK_CACHE-1:0] start_hit2;
  logic [XL_WALK_CACHE-1:0] start_hit3;
  logic [XL_WALK_CACHE-1:0] wc_written_q;

  assign start_hit2 = start_hit2_q & wc_valid_q & ~wc_written_q;
  assign start_hit3 = start_hit3_q & wc_valid_q & ~wc_written_q;

  always_comb begin
    start_idx2 = '0;
    start_idx3 = '0;
    for (int e = XL_WALK_CACHE - 1; e >= 0; e--) begin
      if (start_hit2[e]) start_idx2 = XL_WC_W'(e);
      if (start_hit3[e]) start_idx3 = XL_WC_W'(e);
    end
  end

  assign start_use2 = (start_levels >= 2'd2) && (start_hit2 != '0);
  assign start_use3 = !start_use2 && (start_levels == 2'd3) && (start_hit3 != '0);
  assign start_idx = start_use2 ? start_idx2 : start_idx3;
  assign start_leaf = wc_q[start_idx].leaf;
  assign start_read = wc_q[start_idx].read;
  assign start_write = wc_q[start_idx].write;
  assign start_ppn = wc_q[start_idx].ppn;

  assign start_disabled = (start_func == '0) ||
      (start_func > FUNC_W'(NUM_VF)) || !regs_walk_enable[start_func] ||
      (start_levels == '0) || !cfg_func_ctrl.enable[start_func] ||
      !cfg_func_ctrl.bus_master[start_func];

  always_comb begin
    case (start_levels)
      2'd1:    start_range = start_region != '0;
      2'd2:    start_range = start_region[XL_WC_PREFIX_W-1:PT_INDEX_W] != '0;
      default: start_range = 1'b0;
    endcase
  end

  // ===========================================================================
  // Tag allocation and table reads
  // ===========================================================================

  logic                   alloc_busy_q;
  logic [XL_WALKER_W-1:0] alloc_id_q;
  logic [XL_WALKER_W-1:0] alloc_ptr_q;
  logic                   alloc_pick;
  logic [XL_WALKER_W-1:0] alloc_pick_id;
  logic                   alloc_grant;

  logic                   read_busy_q;
  logic [XL_WALKER_W-1:0] read_id_q;
  logic [XL_WALKER_W-1:0] read_ptr_q;
  logic                   read_pick;
  logic [XL_WALKER_W-1:0] read_pick_id;
  logic                   read_accept;

  always_comb begin
    alloc_pick    = 1'b0;
    alloc_pick_id = '0;
    read_pick     = 1'b0;
    read_pick_id  = '0;
    for (int k = XL_WALKERS - 1; k >= 0; k--) begin
      logic [XL_WALKER_W-1:0] w;
      w = alloc_ptr_q + XL_WALKER_W'(k);
      if ((walk_state_q[w] == W_ALLOC) && !abort_q[w] && !abort_now[w] && !restart_q[w] &&
          !kill_restart[w]) begin
        alloc_pick    = 1'b1;
        alloc_pick_id = w;
      end
      w = read_ptr_q + XL_WALKER_W'(k);
      if (walk_state_q[w] == W_ISSUE) begin
        read_pick    = 1'b1;
        read_pick_id = w;
      end
    end
  end

  assign alloc_grant = alloc_busy_q && cpl_xlate_alloc_ready;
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
      if (!alloc_busy_q) begin
        alloc_busy_q <= alloc_pick;
        alloc_id_q   <= alloc_pick_id;
        if (alloc_pick) begin
          alloc_ptr_q <= alloc_pick_id + 1'b1;
        end
      end else if (alloc_grant) begin
        alloc_busy_q <= 1'b0;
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

  assign xlate_cpl_alloc_valid = alloc_busy_q;
  assign xlate_cpl_alloc = '{
      func: walker_q[alloc_id_q].func,
      lines: READ_LINES_W'(1),
      reserved: 1'b0
    };

  always_comb begin
    walk_read = '0;
    walk_read.kind = EG_MEM_RD;
    walk_read.func = walker_q[read_id_q].func;
    walk_read.tag = walker_q[read_id_q].tag;
    walk_read.addr = ADDR_W'({
      walker_q[read_id_q].table_ppn,
      level_index(walker_q[read_id_q].vpn, walker_q[read_id_q].level),
      3'b000
    });
    walk_read.byte_count = BYTE_COUNT_W'(8);
  end

  assign walk_read_valid = read_busy_q;

  // ===========================================================================
  // Completions
  // ===========================================================================

  logic                         done_valid_q;
  read_done_t                   done_q;
  logic                         done_match;
  logic       [XL_WALKER_W-1:0] done_id;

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

  always_comb begin
    done_match = 1'b0;
    done_id    = '0;
    for (int w = XL_WALKERS - 1; w >= 0; w--) begin
      if ((walk_state_q[w] == W_WAIT) && (walker_q[w].tag == done_q.tag)) begin
        done_match = 1'b1;
        done_id    = XL_WALKER_W'(w);
      end
    end
  end

  // Table entry of the finished read
  logic [        FUNC_W-1:0] done_walker_func;
  logic [XL_WC_PREFIX_W-1:0] done_walker_region;
  logic [    XL_LEVEL_W-1:0] done_walker_level;
  logic [              63:0] done_entry;
  logic                      done_present;
  logic                      done_leaf;
  logic                      done_restart;
  logic                      done_stale;

  assign done_walker_func = walker_q[done_id].func;
  assign done_walker_region = walker_q[done_id].vpn[XL_VPN_W-1:PT_INDEX_W];
  assign done_walker_level = walker_q[done_id].level;
  assign done_entry = done_q.first_qword;
  assign done_present = done_entry[PTE_PRESENT] &&
      !((done_walker_level == 2'd3) && done_entry[PTE_LEAF] && !PAGE_1G_EN);
  assign done_leaf = (done_walker_level == 2'd1) || done_entry[PTE_LEAF];
  assign done_restart = restart_q[done_id] || kill_restart[done_id];
  assign done_stale = stale_q[done_id] || kill_stale[done_id];

  // ===========================================================================
  // Walk cache
  // ===========================================================================

  logic                            wc_insert;
  walk_entry_t                     wc_new;
  logic        [      XL_WC_W-1:0] wc_victim;
  logic        [      XL_WC_W-1:0] wc_rr_q;
  logic        [XL_WALK_CACHE-1:0] wc_kill;

  assign wc_insert = done_valid_q && done_match && !abort_q[done_id] && !abort_now[done_id] &&
      !done_restart && !done_stale && (done_q.status == RD_OK) && done_present &&
      (done_walker_level != 2'd1);
  assign wc_new = '{
      func: done_walker_func,
      level2: done_walker_level == 2'd2,
      prefix: prefix_of(done_walker_region, done_walker_level == 2'd2),
      leaf: done_entry[PTE_LEAF],
      read: done_entry[PTE_READ],
      write: done_entry[PTE_WRITE],
      ppn: done_entry[PHYS_ADDR_W-1:PAGE_SHIFT]
    };

  always_comb begin
    wc_victim = wc_rr_q;
    for (int e = XL_WALK_CACHE - 1; e >= 0; e--) begin
      if (!wc_valid_q[e]) begin
        wc_victim = XL_WC_W'(e);
      end
    end
  end

  // A page command kills the entries whose region holds the page, a raise
  // every entry of the function.
  always_comb begin
    for (int e = 0; e < XL_WALK_CACHE; e++) begin
      wc_kill[e] = pipe_walk_kill_valid_s2 && (wc_q[e].func == pipe_walk_kill_s2.func) &&
          (!pipe_walk_kill_s2.page_only ||
           (wc_q[e].prefix == prefix_of(pipe_walk_kill_s2.vpn[XL_VPN_W-1:PT_INDEX_W],
                                        wc_q[e].level2)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_valid_q   <= '0;
      wc_written_q <= '0;
      wc_rr_q      <= '0;
    end else begin
      wc_written_q <= wc_insert ? (XL_WALK_CACHE'(1) << wc_victim) : '0;
      for (int e = 0; e < XL_WALK_CACHE; e++) begin
        if (wc_insert && (wc_victim == XL_WC_W'(e))) begin
          wc_valid_q[e] <= 1'b1;
        end else if (wc_kill[e]) begin
          wc_valid_q[e] <= 1'b0;
        end
      end
      if (wc_insert) begin
        wc_rr_q <= wc_rr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wc_insert) begin
      wc_q[wc_victim] <= wc_new;
    end
  end

  // ===========================================================================
  // Fill requests
  // ===========================================================================

  logic                   fill_busy_q;
  logic [XL_WALKER_W-1:0] fill_id_q;
  logic [XL_WALKER_W-1:0] fill_ptr_q;
  logic                   fill_pick;
  logic [XL_WALKER_W-1:0] fill_pick_id;
  logic                   fill_accept;

  always_comb begin
    fill_pick    = 1'b0;
    fill_pick_id = '0;
    for (int k = XL_WALKERS - 1; k >= 0; k--) begin
      logic [XL_WALKER_W-1:0] w;
      w = fill_ptr_q + XL_WALKER_W'(k);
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
      if (fill_pick) begin
        fill_ptr_q <= fill_pick_id + 1'b1;
      end
    end else if (fill_accept) begin
      fill_busy_q <= 1'b0;
    end
  end

  assign walk_pipe_fill_valid = fill_busy_q;
  assign walk_pipe_fill = '{
      walker: fill_id_q,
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

  always_comb begin
    for (int w = 0; w < XL_WALKERS; w++) begin
      deliver[w]        = 1'b0;
      deliver_status[w] = XL_VF_DISABLED;
      if (abort_now[w]) begin
        deliver[w] = 1'b1;
      end else if (abort_q[w]) begin
        deliver[w] = 1'b0;
      end else if (start_b_valid_q && (start_b_id_q == XL_WALKER_W'(w)) &&
                   (walk_state_q[w] == W_START) && !restart_q[w]) begin
        deliver[w]        = start_disabled || start_range;
        deliver_status[w] = start_disabled ? XL_VF_DISABLED : XL_OUT_OF_RANGE;
      end else if (done_valid_q && done_match && (done_id == XL_WALKER_W'(w)) && !done_restart) begin
        deliver[w]        = (done_q.status != RD_OK) || !done_present;
        deliver_status[w] = (done_q.status != RD_OK) ? XL_READ_ERROR : XL_NOT_PRESENT;
      end else if (pipe_walk_fill_done_s2 && (pipe_walk_fill_walker_s2 == XL_WALKER_W'(w)) &&
                   (walk_state_q[w] == W_FILL_WAIT) && !restart_q[w]) begin
        deliver[w]        = 1'b1;
        deliver_status[w] = XL_OK;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < XL_WALKERS; w++) begin
        walk_state_q[w] <= W_IDLE;
      end
      restart_q <= '0;
      stale_q   <= '0;
      abort_q   <= '0;
    end else begin
      for (int w = 0; w < XL_WALKERS; w++) begin
        logic is_start;
        logic is_done;
        logic is_fill_done;
        logic is_new;
        is_new       = attach_b_valid_q && attach_start && (attach_idle_id == XL_WALKER_W'(w));
        is_start     = start_b_valid_q && (start_b_id_q == XL_WALKER_W'(w));
        is_done      = done_valid_q && done_match && (done_id == XL_WALKER_W'(w));
        is_fill_done = pipe_walk_fill_done_s2 && (pipe_walk_fill_walker_s2 == XL_WALKER_W'(w));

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
            if (alloc_grant && (alloc_id_q == XL_WALKER_W'(w))) begin
              walk_state_q[w] <= W_ISSUE;
            end else if (!(alloc_busy_q && (alloc_id_q == XL_WALKER_W'(w)))) begin
              if (abort_q[w] || abort_now[w]) begin
                walk_state_q[w] <= W_IDLE;
              end else if (restart_q[w] || kill_restart[w]) begin
                walk_state_q[w] <= W_START;
                restart_q[w]    <= 1'b0;
                stale_q[w]      <= 1'b0;
              end
            end
          end

          W_ISSUE: begin
            if (read_accept && (read_id_q == XL_WALKER_W'(w))) begin
              walk_state_q[w] <= W_WAIT;
            end
          end

          W_WAIT: begin
            if (is_done) begin
              if (abort_q[w] || abort_now[w]) begin
                walk_state_q[w] <= W_IDLE;
              end else if (done_restart) begin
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
            if (fill_accept && (fill_id_q == XL_WALKER_W'(w))) begin
              walk_state_q[w] <= W_FILL_WAIT;
            end else if (!(fill_busy_q && (fill_id_q == XL_WALKER_W'(w)))) begin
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

  // Walker datapath
  always_ff @(posedge clk) begin
    for (int w = 0; w < XL_WALKERS; w++) begin
      if (attach_b_valid_q && attach_start && (attach_idle_id == XL_WALKER_W'(w))) begin
        walker_q[w].func <= attach_func;
        walker_q[w].vpn  <= attach_vpn;
      end else if (start_b_valid_q && (start_b_id_q == XL_WALKER_W'(w))) begin
        if (start_use2 || start_use3) begin
          walker_q[w].level     <= start_use2 ? 2'd1 : 2'd2;
          walker_q[w].table_ppn <= start_ppn;
          walker_q[w].size      <= start_use2 ? PAGE_2M : PAGE_1G;
          walker_q[w].read      <= start_read;
          walker_q[w].write     <= start_write;
        end else begin
          walker_q[w].level     <= start_levels;
          walker_q[w].table_ppn <= regs_walk_root[start_func];
        end
      end else if (alloc_grant && (alloc_id_q == XL_WALKER_W'(w))) begin
        walker_q[w].tag <= cpl_xlate_alloc_tag;
      end else if (done_valid_q && done_match && (done_id == XL_WALKER_W'(w))) begin
        walker_q[w].level     <= done_walker_level - 1'b1;
        walker_q[w].table_ppn <= done_entry[PHYS_ADDR_W-1:PAGE_SHIFT];
        walker_q[w].size      <= page_size_e'(done_walker_level - 1'b1);
        walker_q[w].read      <= done_entry[PTE_READ];
        walker_q[w].write     <= done_entry[PTE_WRITE];
      end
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
        busy = miss_alloc && (32'(pipe_walk_miss_s3.req.func) == f);
        for (int i = 0; i < XL_WAITERS; i++) begin
          if ((waiter_state_q[i] != WT_FREE) && (32'(waiter_q[i].req.func) == f)) begin
            busy = 1'b1;
          end
        end
        for (int w = 0; w < XL_WALKERS; w++) begin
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
