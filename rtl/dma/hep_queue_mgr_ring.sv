// =============================================================================
// hep_queue_mgr_ring.sv : ring table and operation select
// =============================================================================

module hep_queue_mgr_ring
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int TX_FIFO_DEPTH = 4
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                clear_all,
  input  logic [NUM_FUNC-1:0] quiesce_req,
  input  logic [NUM_FUNC-1:0] reset_req,
  output logic [NUM_FUNC-1:0] reset_ack,

  // Register operations and settings
  input  logic                       reg_op_valid,
  input  reg_op_t                    reg_op,
  input  qmap_t                      qmap                  [NUM_QUEUE_PAIRS],
  input  logic    [  WB_TIMER_W-1:0] wb_timer,
  input  logic    [IDLE_TIMER_W-1:0] idle_timer,
  output logic                       qmap_write_valid,
  output logic    [     QUEUE_W-1:0] qmap_write_pair,
  output qmap_t                      qmap_write_value,
  output logic                       wb_timer_write_valid,
  output logic    [  WB_TIMER_W-1:0] wb_timer_write_value,
  output logic                       idle_timer_write_valid,
  output logic    [IDLE_TIMER_W-1:0] idle_timer_write_value,

  // Operation sources
  input  logic                      handout_valid,
  input  logic    [     RING_W-1:0] handout_ring,
  input  logic    [   XL_CTX_W-1:0] handout_ctx,
  input  logic    [     WAIT_W-1:0] handout_entry,
  input  logic                      handout_refuse,
  output logic                      handout_take,
  output logic    [  NUM_RINGS-1:0] handout_ready,
  input  logic                      retire_valid,
  input  retire_t                   retire,
  output logic                      retire_take,
  input  logic                      commit_valid,
  input  commit_t                   commit,
  output logic                      commit_take,
  input  logic                      slot_avail,
  input  logic    [READ_SLOT_W-1:0] slot_id,
  output logic                      slot_take,
  output logic    [     RING_W-1:0] slot_take_ring,
  output logic    [     FUNC_W-1:0] slot_take_func,
  output logic                      slot_release,
  output logic    [READ_SLOT_W-1:0] slot_release_id,
  input  logic    [ READ_SLOTS-1:0] slot_stale,
  output logic                      slot_park,
  output logic                      slot_free,
  output logic    [READ_SLOT_W-1:0] slot_event_id,
  output logic                      kill_valid,
  output logic    [     RING_W-1:0] kill_ring,
  input  logic                      record_avail,
  input  logic    [WB_RECORD_W-1:0] record_id,
  output logic                      record_take,
  output logic                      record_release,
  output logic    [WB_RECORD_W-1:0] record_release_id,
  input  logic                      tx_pop,
  input  logic                      irq_room,

  // Done intake
  input  logic                    done_arm_valid,
  input  logic [      RING_W-1:0] done_arm_ring,
  input  logic                    done_check_valid,
  input  logic [      RING_W-1:0] done_check_ring,
  input  logic                    wb_idle_valid,
  input  logic [      RING_W-1:0] wb_idle_ring,
  output logic [RING_INDEX_W-1:0] ring_head       [NUM_RINGS],
  output logic [RING_INDEX_W-1:0] ring_handout    [NUM_RINGS],
  output logic [             3:0] ring_size_log   [NUM_RINGS],
  output logic [   NUM_RINGS-1:0] ring_expired,

  // Stage outputs
  output logic                            stage2_valid,
  output stage_t                          stage2,
  output logic                            map_write_valid,
  output logic       [RING_W+WSLOT_W-1:0] map_write_addr,
  output logic       [       CHUNK_W-1:0] map_write_chunk,
  output logic                            done_clear_valid,
  output logic       [       CHUNK_W-1:0] done_clear_chunk,
  output logic       [    DESC_BATCH-1:0] done_clear_mask,
  output logic                            base_write_valid,
  output logic       [        RING_W-1:0] base_write_ring,
  output logic       [               1:0] base_write_dw,
  output logic       [              63:7] base_write_value,
  input  logic                            chunk_free_valid,
  input  logic       [       CHUNK_W-1:0] chunk_free_id,
  output logic                            irq_push_valid,
  output irq_event_t                      irq_push,
  output logic       [      NUM_FUNC-1:0] pipe_func_busy,
  output logic                            done_clear_check,
  output logic                            commit_in_range,
  output logic       [       CHUNK_W-1:0] borrowed
);

  localparam int COUNT_W = 4;
  localparam int TX_CREDIT_W = $clog2(TX_FIFO_DEPTH + 1);

  // ===========================================================================
  // Ring state
  // ===========================================================================

  logic [      NUM_RINGS-1:0] enable_q;
  logic [      NUM_RINGS-1:0] error_q;
  logic [      NUM_RINGS-1:0] irq_enable_q;
  logic [      NUM_RINGS-1:0] drain_q;
  logic [      NUM_RINGS-1:0] base_low_set_q;
  logic [      NUM_RINGS-1:0] base_high_set_q;
  logic [       VECTOR_W-1:0] vector_q        [NUM_RINGS];
  logic [                3:0] size_log_q      [NUM_RINGS];
  logic [   RING_INDEX_W-1:0] tail_q          [NUM_RINGS];
  logic [   RING_INDEX_W-1:0] fetch_q         [NUM_RINGS];
  logic [   RING_INDEX_W-1:0] ready_q         [NUM_RINGS];
  logic [   RING_INDEX_W-1:0] handout_q       [NUM_RINGS];
  logic [   RING_INDEX_W-1:0] head_q          [NUM_RINGS];
  logic [CHUNKS_PER_RING-1:0] chunk_valid_q   [NUM_RINGS];
  logic [        COUNT_W-1:0] chunk_count_q   [NUM_RINGS];
  logic [        COUNT_W-1:0] read_count_q    [NUM_RINGS];
  logic [      NUM_RINGS-1:0] wb_busy_q;
  logic [      NUM_RINGS-1:0] wb_check_q;
  logic [      NUM_RINGS-1:0] wb_expired_q;
  logic [      NUM_RINGS-1:0] wb_armed_q;
  logic [        STAMP_W-1:0] wb_stamp_q      [NUM_RINGS];
  logic [                6:0] done_count_q    [NUM_RINGS];
  logic [        STAMP_W-1:0] idle_stamp_q    [NUM_RINGS];
  logic [      NUM_RINGS-1:0] idle_req_q;
  logic [      NUM_RINGS-1:0] idle_hold_q;
  logic [        CHUNK_W-1:0] borrowed_q;
  logic [               19:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  function automatic logic [RING_INDEX_W-1:0] size_mask(logic [3:0] size_log);
    return RING_INDEX_W'((13'd1 << size_log) - 13'd1);
  endfunction

  function automatic logic [WSLOT_W-1:0] wslot(logic [RING_INDEX_W-1:0] index);
    return index[WSLOT_W+SLOT_W-1:SLOT_W];
  endfunction

  // Owner and service of each ring. Function vectors are padded to the
  // range of a function index.
  logic [NUM_RINGS-1:0] blocked;
  logic [   FUNC_W-1:0] owner          [NUM_RINGS];
  logic [2**FUNC_W-1:0] quiesce_padded;
  logic [2**FUNC_W-1:0] reset_padded;

  assign quiesce_padded = (2 ** FUNC_W)'(quiesce_req);
  assign reset_padded   = (2 ** FUNC_W)'(reset_req);

  always_comb begin
    for (int n = 0; n < NUM_RINGS; n++) begin
      owner[n] = qmap[n[QUEUE_W-1:0]].func;
      blocked[n] = !qmap[n[QUEUE_W-1:0]].valid
                || quiesce_padded[qmap[n[QUEUE_W-1:0]].func]
                || reset_padded[qmap[n[QUEUE_W-1:0]].func];
    end
  end

  // ===========================================================================
  // Ready maps
  // ===========================================================================

  logic [NUM_RINGS-1:0] fetch_ready;
  logic [NUM_RINGS-1:0] push_ready;
  logic [NUM_RINGS-1:0] wb_ready;
  logic                 pool_avail;
  logic [  CHUNK_W-1:0] pool_id;

  always_comb begin
    for (int n = 0; n < NUM_RINGS; n++) begin
      logic ring_serving;
      logic chunk_ok;
      ring_serving = enable_q[n] && !error_q[n] && !blocked[n] && !drain_q[n];
      chunk_ok = chunk_valid_q[n][wslot(fetch_q[n])] ?
        (fetch_q[n][2:0] != '0 || size_log_q[n] <= 4'd6) :
        (chunk_count_q[n] == '0 || (chunk_count_q[n] < COUNT_W'(CHUNKS_PER_RING) &&
                                    !idle_hold_q[n] && borrowed_q < CHUNK_W'(SHARED_CHUNKS)));
      fetch_ready[n]   = ring_serving && tail_q[n] != fetch_q[n]
                      && read_count_q[n] < COUNT_W'(READS_PER_RING) && chunk_ok;
      push_ready[n] = (n >= NUM_QUEUE_PAIRS) && ring_serving && handout_q[n] != ready_q[n];
      handout_ready[n] = !ring_serving || handout_q[n] == tail_q[n] || handout_q[n] != ready_q[n];
      wb_ready[n] = wb_check_q[n] && !wb_busy_q[n] && !blocked[n];
      ring_head[n] = head_q[n];
      ring_handout[n] = handout_q[n];
      ring_size_log[n] = size_log_q[n];
    end
  end

  assign ring_expired = wb_expired_q;

  // ===========================================================================
  // Pickers
  // ===========================================================================

  logic              fetch_pick_valid;
  logic [RING_W-1:0] fetch_pick;
  logic              push_pick_valid;
  logic [RING_W-1:0] push_pick;
  logic              wb_pick_valid;
  logic [RING_W-1:0] wb_pick;
  logic              idle_pick_valid;
  logic [RING_W-1:0] idle_pick;
  logic              drain_pick_valid;
  logic [RING_W-1:0] drain_pick;
  logic              fetch_take;
  logic              push_take;
  logic              wb_take;
  logic              idle_take;
  logic              drain_take;
  logic              pool_take;

  hep_queue_mgr_pick #(
    .WIDTH(NUM_RINGS)
  ) u_fetch_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (fetch_ready),
    .take      (fetch_take),
    .pick_valid(fetch_pick_valid),
    .pick_index(fetch_pick)
  );

  hep_queue_mgr_pick #(
    .WIDTH(NUM_RINGS)
  ) u_push_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (push_ready),
    .take      (push_take),
    .pick_valid(push_pick_valid),
    .pick_index(push_pick)
  );

  hep_queue_mgr_pick #(
    .WIDTH(NUM_RINGS)
  ) u_wb_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (wb_ready),
    .take      (wb_take),
    .pick_valid(wb_pick_valid),
    .pick_index(wb_pick)
  );

  hep_queue_mgr_pick #(
    .WIDTH(NUM_RINGS)
  ) u_idle_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (idle_req_q),
    .take      (idle_take),
    .pick_valid(idle_pick_valid),
    .pick_index(idle_pick)
  );

  hep_queue_mgr_pick #(
    .WIDTH(NUM_RINGS)
  ) u_drain_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (drain_q),
    .take      (drain_take),
    .pick_valid(drain_pick_valid),
    .pick_index(drain_pick)
  );

  // ===========================================================================
  // Chunk pool
  // ===========================================================================

  logic [CHUNKS-1:0] pool_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q <= '1;
    end else if (clear_all) begin
      pool_free_q <= '1;
    end else begin
      if (chunk_free_valid) pool_free_q[chunk_free_id] <= 1'b1;
      if (pool_take) pool_free_q[pool_id] <= 1'b0;
    end
  end

  hep_queue_mgr_pick #(
    .WIDTH (CHUNKS),
    .GROUP (32),
    .ROTATE(1'b0)
  ) u_pool_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (pool_free_q),
    .take      (pool_take),
    .pick_valid(pool_avail),
    .pick_index(pool_id)
  );

  // ===========================================================================
  // Reset sweep
  // ===========================================================================
  // A sweep visits every ring once and resets those of the functions that
  // were in reset when it started. Rings then free their chunks, and the
  // functions are acknowledged when no ring is draining.

  logic                 sweep_active_q;
  logic                 sweep_wait_q;
  logic [   RING_W-1:0] sweep_ring_q;
  logic [ NUM_FUNC-1:0] sweep_mask_q;
  logic [ NUM_FUNC-1:0] reset_ack_q;
  logic [ NUM_FUNC-1:0] reset_pending;
  logic                 sweep_hit;
  logic                 reset_take;
  logic                 pipe_reset_busy;
  logic [2**FUNC_W-1:0] sweep_mask_padded;

  assign reset_pending = reset_req & ~reset_ack_q;
  assign sweep_mask_padded = (2 ** FUNC_W)'(sweep_mask_q);
  assign sweep_hit         = sweep_active_q && !sweep_wait_q
                          && qmap[sweep_ring_q[QUEUE_W-1:0]].valid
                          && sweep_mask_padded[qmap[sweep_ring_q[QUEUE_W-1:0]].func];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      sweep_wait_q   <= 1'b0;
      sweep_ring_q   <= '0;
      sweep_mask_q   <= '0;
      reset_ack_q    <= '0;
    end else if (reset_req[PF_FUNC]) begin
      // The PF reset clears everything at once
      sweep_active_q <= 1'b0;
      sweep_wait_q   <= 1'b0;
      reset_ack_q    <= reset_req;
    end else begin
      reset_ack_q <= reset_ack_q & reset_req;
      if (!sweep_active_q) begin
        if (reset_pending != '0) begin
          sweep_active_q <= 1'b1;
          sweep_wait_q   <= 1'b0;
          sweep_ring_q   <= '0;
          sweep_mask_q   <= reset_pending;
        end
      end else if (!sweep_wait_q) begin
        if (!sweep_hit || reset_take) begin
          sweep_ring_q <= sweep_ring_q + 1'b1;
          if (sweep_ring_q == RING_W'(NUM_RINGS - 1)) sweep_wait_q <= 1'b1;
        end
      end else if (drain_q == '0 && !pipe_reset_busy) begin
        sweep_active_q <= 1'b0;
        reset_ack_q    <= (reset_ack_q | sweep_mask_q) & reset_req;
      end
    end
  end

  assign reset_ack = reset_ack_q;

  // ===========================================================================
  // Timer scan
  // ===========================================================================
  // Eight rings are checked a cycle, so a timer is seen at most 32 cycles
  // after it expires.

  localparam int SCAN_RINGS = 8;
  localparam int SCAN_STEPS = NUM_RINGS / SCAN_RINGS;

  logic [$clog2(SCAN_STEPS)-1:0] scan_q;
  logic [         NUM_RINGS-1:0] scan_idle;
  logic [         NUM_RINGS-1:0] scan_expire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
    end
  end

  always_comb begin
    scan_idle   = '0;
    scan_expire = '0;
    for (int i = 0; i < SCAN_RINGS; i++) begin
      logic [RING_W-1:0] n;
      n = {scan_q, 3'(i)};
      scan_idle[n]   = (STAMP_W'(now_q[19:4] - idle_stamp_q[n]) >= STAMP_W'(idle_timer[19:4]))
                    && chunk_count_q[n] >= COUNT_W'(2) && read_count_q[n] == '0
                    && !drain_q[n] && !blocked[n];
      scan_expire[n] = wb_armed_q[n]
                    && (STAMP_W'(now_q[15:0] - wb_stamp_q[n]) >= STAMP_W'(wb_timer));
    end
  end

  // ===========================================================================
  // Operation select
  // ===========================================================================

  op_t                    op_q;
  logic                   op_valid_q;
  op_t                    op_next;
  logic                   op_next_valid;
  logic [            2:0] rotate_q;
  logic [TX_CREDIT_W-1:0] tx_credit_q;
  logic                   tx_refund;
  logic                   tx_spend;

  // Five requesters, padded to the range of the rotated index
  logic [            7:0] shared_valid;
  logic [            2:0] shared_winner;
  logic                   shared_any;

  assign shared_valid[0]   = handout_valid;
  assign shared_valid[1]   = push_pick_valid && tx_credit_q != '0;
  assign shared_valid[2]   = wb_pick_valid && record_avail;
  assign shared_valid[3]   = fetch_pick_valid && slot_avail;
  assign shared_valid[4]   = idle_pick_valid;
  assign shared_valid[7:5] = '0;

  always_comb begin
    shared_any    = 1'b0;
    shared_winner = '0;
    for (int k = 4; k >= 0; k--) begin
      logic [3:0] s;
      s = {1'b0, rotate_q} + 4'(k);
      if (s >= 4'd5) s = s - 4'd5;
      if (shared_valid[s[2:0]]) begin
        shared_any    = 1'b1;
        shared_winner = s[2:0];
      end
    end
  end

  always_comb begin
    op_next       = '0;
    op_next_valid = 1'b1;
    handout_take  = 1'b0;
    retire_take   = 1'b0;
    commit_take   = 1'b0;
    fetch_take    = 1'b0;
    push_take     = 1'b0;
    wb_take       = 1'b0;
    idle_take     = 1'b0;
    drain_take    = 1'b0;
    reset_take    = 1'b0;
    slot_take     = 1'b0;
    record_take   = 1'b0;
    tx_spend      = 1'b0;
    if (clear_all) begin
      op_next_valid = 1'b0;
    end else if (reg_op_valid) begin
      op_next.kind   = OP_REG;
      op_next.reg_op = reg_op;
      op_next.ring   = {reg_op.field[2], reg_op.pair};
    end else if (commit_valid && irq_room) begin
      op_next.kind   = OP_WBCOMMIT;
      op_next.ring   = commit.ring;
      op_next.record = commit.record;
      op_next.count  = commit.count;
      op_next.chunk  = commit.chunk;
      op_next.error  = commit.error;
      commit_take    = 1'b1;
    end else if (retire_valid && irq_room) begin
      op_next.kind   = OP_RETIRE;
      op_next.ring   = retire.ring;
      op_next.slot   = retire.slot;
      op_next.start  = retire.start;
      op_next.finish = retire.finish;
      op_next.error  = retire.error;
      retire_take    = 1'b1;
    end else if (sweep_hit) begin
      op_next.kind = OP_RESET;
      op_next.ring = sweep_ring_q;
      reset_take   = 1'b1;
    end else if (drain_pick_valid) begin
      op_next.kind = OP_FREE;
      op_next.ring = drain_pick;
      drain_take   = 1'b1;
    end else if (shared_any) begin
      case (shared_winner)
        3'd0: begin
          op_next.kind   = OP_HANDOUT;
          op_next.ring   = handout_ring;
          op_next.ctx    = handout_ctx;
          op_next.entry  = handout_entry;
          op_next.refuse = handout_refuse;
          handout_take   = 1'b1;
        end
        3'd1: begin
          op_next.kind = OP_TXPUSH;
          op_next.ring = push_pick;
          push_take    = 1'b1;
          tx_spend     = 1'b1;
        end
        3'd2: begin
          op_next.kind   = OP_WBCHECK;
          op_next.ring   = wb_pick;
          op_next.record = record_id;
          wb_take        = 1'b1;
          record_take    = 1'b1;
        end
        3'd3: begin
          op_next.kind = OP_FETCH;
          op_next.ring = fetch_pick;
          op_next.slot = slot_id;
          fetch_take   = 1'b1;
          slot_take    = 1'b1;
        end
        default: begin
          op_next.kind = OP_IDLE;
          op_next.ring = idle_pick;
          idle_take    = 1'b1;
        end
      endcase
    end else begin
      op_next_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      rotate_q   <= '0;
    end else begin
      op_valid_q <= op_next_valid;
      if (shared_any && op_next_valid && !reg_op_valid && !commit_take && !retire_take
          && !reset_take && !drain_take) begin
        rotate_q <= (shared_winner == 3'd4) ? 3'd0 : shared_winner + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    op_q <= op_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_credit_q <= TX_CREDIT_W'(TX_FIFO_DEPTH);
    end else begin
      tx_credit_q <= tx_credit_q - TX_CREDIT_W'(tx_spend) + TX_CREDIT_W'(tx_refund)
                   + TX_CREDIT_W'(tx_pop);
    end
  end

  // ===========================================================================
  // Ring stage
  // ===========================================================================

  logic [      RING_W-1:0] r;
  logic [RING_INDEX_W-1:0] mask;
  logic [RING_INDEX_W-1:0] tail_distance;
  logic [             3:0] fetch_count;
  logic [RING_INDEX_W-1:0] fetch_next;
  logic [     WSLOT_W-1:0] fetch_wslot;
  logic                    fetch_chunk_valid;
  logic                    fetch_alloc;
  logic                    fetch_go;
  logic                    serving;
  logic [RING_INDEX_W-1:0] head_next;
  logic                    commit_frees;
  logic [     WSLOT_W-1:0] free_wslot;
  logic                    free_found;
  logic [  RING_INDEX_W:0] offset_fetch;
  logic [  RING_INDEX_W:0] offset_handout;
  logic [  RING_INDEX_W:0] offset_keep;
  logic                    idle_go;
  logic [RING_INDEX_W-1:0] idle_rewind;
  logic                    enable_rise;
  logic [             3:0] size_written;
  logic [            63:0] ctrl_word;
  logic                    ring_op_free;

  assign r                 = op_q.ring;
  assign mask              = size_mask(size_log_q[r]);
  assign serving           = enable_q[r] && !error_q[r] && !blocked[r] && !drain_q[r];

  // Fetch extent: to the end of the group, never past tail
  assign tail_distance     = (tail_q[r] - fetch_q[r]) & mask;
  assign fetch_wslot       = wslot(fetch_q[r]);
  assign fetch_chunk_valid = chunk_valid_q[r][fetch_wslot];
  always_comb begin
    logic [3:0] to_group_end;
    to_group_end = 4'd8 - {1'b0, fetch_q[r][2:0]};
    fetch_count  = (tail_distance < RING_INDEX_W'(to_group_end)) ? 4'(tail_distance) : to_group_end;
  end
  assign fetch_next = (fetch_q[r] + RING_INDEX_W'(fetch_count)) & mask;
  assign fetch_alloc = !fetch_chunk_valid;
  assign fetch_go    = serving && tail_distance != '0
                    && read_count_q[r] < COUNT_W'(READS_PER_RING)
                    && (fetch_chunk_valid
                        ? (fetch_q[r][2:0] != '0 || size_log_q[r] <= 4'd6)
                        : (pool_avail
                           && (chunk_count_q[r] == '0
                               || (chunk_count_q[r] < COUNT_W'(CHUNKS_PER_RING)
                                   && !idle_hold_q[r]
                                   && borrowed_q < CHUNK_W'(SHARED_CHUNKS)))));

  // Writeback commit: the group's chunk is freed once head leaves it, unless
  // a small ring has already wrapped into the same group.
  assign head_next = (head_q[r] + RING_INDEX_W'(op_q.count)) & mask;
  assign commit_frees = head_next[2:0] == '0 && chunk_valid_q[r][wslot(
    head_q[r]
  )] && !(wslot(
    fetch_q[r]
  ) == wslot(
    head_q[r]
  ) && fetch_q[r][2:0] != '0);

  // Lowest chunk still held, for draining
  always_comb begin
    free_found = 1'b0;
    free_wslot = '0;
    for (int w = CHUNKS_PER_RING - 1; w >= 0; w--) begin
      if (chunk_valid_q[r][w]) begin
        free_found = 1'b1;
        free_wslot = WSLOT_W'(w);
      end
    end
  end

  // Idle return: the last group held beyond the hand-out point goes back
  always_comb begin
    logic [RING_INDEX_W:0] rounded;
    offset_fetch = {1'b0, (fetch_q[r] - head_q[r]) & mask} + {10'd0, head_q[r][2:0]};
    offset_handout = {1'b0, (handout_q[r] - head_q[r]) & mask} + {10'd0, head_q[r][2:0]};
    rounded = (offset_handout + 13'd7) & ~13'd7;
    offset_keep = (rounded < 13'd8) ? 13'd8 : rounded;
    idle_go        = !blocked[r] && !drain_q[r] && read_count_q[r] == '0
                  && chunk_count_q[r] >= COUNT_W'(2)
                  && offset_fetch > offset_keep
                  && offset_fetch <= (13'd1 << size_log_q[r])
                  && chunk_valid_q[r][wslot(((fetch_q[r]-1'b1)&mask))];
    idle_rewind = ((fetch_q[r] - 1'b1) & mask) & ~RING_INDEX_W'(7);
  end

  assign enable_rise  = op_q.reg_op.write && op_q.reg_op.dw_enable[0]
                     && op_q.reg_op.wdata[CTRL_ENABLE] && !enable_q[r] && head_q[r] == handout_q[r];
  assign size_written = (op_q.reg_op.wdata[3:0] < 4'(RING_SIZE_LOG_MIN)) ? 4'(RING_SIZE_LOG_MIN)
                      : (op_q.reg_op.wdata[3:0] > 4'(RING_SIZE_LOG_MAX)) ? 4'(RING_SIZE_LOG_MAX)
                      : op_q.reg_op.wdata[3:0];

  always_comb begin
    ctrl_word                            = '0;
    ctrl_word[CTRL_SIZE_LSB+:4]          = size_log_q[r];
    ctrl_word[CTRL_ENABLE]               = enable_q[r];
    ctrl_word[CTRL_VECTOR_LSB+:VECTOR_W] = vector_q[r];
    ctrl_word[CTRL_IRQ_ENABLE]           = irq_enable_q[r];
    ctrl_word[CTRL_BUSY]                 = head_q[r] != handout_q[r];
    ctrl_word[CTRL_ERROR]                = error_q[r];
  end

  // Decisions of the current operation
  logic            do_reg_ring;
  logic            do_handout;
  logic            do_push;
  logic            do_fetch;
  logic            do_retire;
  logic            do_park;
  logic            do_wbcheck;
  logic            do_commit;
  logic            do_reset;
  logic            do_free;
  logic            do_idle;
  logic            do_enable;
  logic            do_disable;
  logic            do_error_irq;
  handout_result_e handout_result;

  always_comb begin
    do_reg_ring    = op_valid_q && op_q.kind == OP_REG && op_q.reg_op.kind == REG_RING;
    do_handout     = 1'b0;
    do_push        = 1'b0;
    do_fetch       = 1'b0;
    do_retire      = 1'b0;
    do_park        = 1'b0;
    do_wbcheck     = 1'b0;
    do_commit      = 1'b0;
    do_reset       = 1'b0;
    do_free        = 1'b0;
    do_idle        = 1'b0;
    do_enable      = 1'b0;
    do_disable     = 1'b0;
    do_error_irq   = 1'b0;
    ring_op_free   = 1'b0;
    handout_result = HO_RETRY;
    if (op_valid_q) begin
      case (op_q.kind)
        OP_REG: begin
          if (do_reg_ring && op_q.reg_op.write && op_q.reg_op.field[1:0] == 2'd1
              && op_q.reg_op.dw_enable[0]) begin
            do_enable  = enable_rise;
            do_disable = !op_q.reg_op.wdata[CTRL_ENABLE] && enable_q[r];
          end
        end
        OP_HANDOUT: begin
          if (op_q.refuse || !enable_q[r] || error_q[r] || blocked[r]) begin
            handout_result = HO_DISABLED;
          end else if (handout_q[r] == tail_q[r]) begin
            handout_result = HO_EMPTY;
          end else if (!drain_q[r] && handout_q[r] != ready_q[r]) begin
            handout_result = HO_OK;
            do_handout     = 1'b1;
          end
        end
        OP_TXPUSH:  do_push = serving && handout_q[r] != ready_q[r];
        OP_FETCH:   do_fetch = fetch_go;
        OP_RETIRE: begin
          if (slot_stale[op_q.slot]) begin
            ring_op_free = 1'b1;
          end else if (op_q.start == ready_q[r]) begin
            do_retire    = 1'b1;
            do_error_irq = op_q.error && !error_q[r] && irq_enable_q[r];
          end else begin
            do_park = 1'b1;
          end
        end
        OP_WBCHECK: do_wbcheck = !blocked[r] && !wb_busy_q[r] && head_q[r] != handout_q[r];
        OP_WBCOMMIT: begin
          // A writeback that failed translation stops the ring instead
          do_commit    = !op_q.error;
          do_error_irq = op_q.error && !error_q[r] && irq_enable_q[r];
        end
        OP_RESET:   do_reset = 1'b1;
        OP_FREE:    do_free = 1'b1;
        OP_IDLE:    do_idle = idle_go;
        default:    ;
      endcase
    end
  end

  assign tx_refund = op_valid_q && op_q.kind == OP_TXPUSH && !do_push;
  assign pool_take = do_fetch && fetch_alloc;

  // Read slots, records and side effects
  assign slot_release = op_valid_q && op_q.kind == OP_FETCH && !do_fetch;
  assign slot_release_id = op_q.slot;
  assign slot_park = do_park;
  assign slot_free = do_retire || ring_op_free;
  assign slot_event_id = op_q.slot;
  assign record_release    = (op_valid_q && op_q.kind == OP_WBCHECK && !do_wbcheck)
                          || (op_valid_q && op_q.kind == OP_WBCOMMIT);
  assign record_release_id = op_q.record;
  assign kill_valid = do_enable || do_reset;
  assign kill_ring = r;

  assign map_write_valid = pool_take;
  assign map_write_addr = {r, fetch_wslot};
  assign map_write_chunk = pool_id;

  always_comb begin
    done_clear_valid = 1'b0;
    done_clear_chunk = pool_id;
    done_clear_mask  = '1;
    if (pool_take) begin
      done_clear_valid = 1'b1;
    end else if (do_commit) begin
      done_clear_valid = 1'b1;
      done_clear_chunk = op_q.chunk;
      done_clear_mask  = DESC_BATCH'(((9'd1 << op_q.count) - 9'd1) << head_q[r][2:0]);
    end
  end

  assign done_clear_check = do_commit;
  assign commit_in_range  = !do_commit
                         || RING_INDEX_W'(op_q.count) <= ((handout_q[r] - head_q[r]) & mask);
  assign borrowed = borrowed_q;

  assign base_write_valid = do_reg_ring && op_q.reg_op.write && op_q.reg_op.field[1:0] == 2'd0
                         && !enable_q[r];
  assign base_write_ring = r;
  assign base_write_dw = op_q.reg_op.dw_enable;
  assign base_write_value = op_q.reg_op.wdata[63:7];

  assign irq_push_valid = do_error_irq || (do_commit && irq_enable_q[r]);
  assign irq_push.func = owner[r];
  assign irq_push.vector = vector_q[r];
  assign irq_push.frames = do_commit ? IRQ_FRAMES_W'(op_q.count) : IRQ_FRAMES_W'(1);

  // Settings written through the pipeline keep arrival order with ring writes
  assign qmap_write_valid       = op_valid_q && op_q.kind == OP_REG && op_q.reg_op.write
                               && op_q.reg_op.kind == REG_QMAP && op_q.reg_op.dw_enable[0]
                               && !enable_q[{1'b0, op_q.reg_op.pair}]
                               && !enable_q[{1'b1, op_q.reg_op.pair}];
  assign qmap_write_pair = op_q.reg_op.pair;
  assign qmap_write_value.valid = op_q.reg_op.wdata[QMAP_VALID];
  assign qmap_write_value.func = op_q.reg_op.wdata[FUNC_W-1:0];
  assign qmap_write_value.local_queue = op_q.reg_op.wdata[QMAP_LOCAL_LSB+:LOCAL_QUEUE_W];
  assign wb_timer_write_valid   = op_valid_q && op_q.kind == OP_REG && op_q.reg_op.write
                               && op_q.reg_op.kind == REG_WBT && op_q.reg_op.dw_enable[0];
  assign wb_timer_write_value = op_q.reg_op.wdata[WB_TIMER_W-1:0];
  assign idle_timer_write_valid = op_valid_q && op_q.kind == OP_REG && op_q.reg_op.write
                               && op_q.reg_op.kind == REG_IDLET && op_q.reg_op.dw_enable[0];
  assign idle_timer_write_value = op_q.reg_op.wdata[IDLE_TIMER_W-1:0];

  // ===========================================================================
  // State update
  // ===========================================================================

  logic       chunk_dec;
  logic       chunk_inc;
  logic [2:0] chunk_dec_wslot;

  always_comb begin
    chunk_inc       = pool_take;
    chunk_dec       = 1'b0;
    chunk_dec_wslot = wslot(head_q[r]);
    if (do_commit && commit_frees) begin
      chunk_dec = 1'b1;
    end else if (do_free && free_found) begin
      chunk_dec       = 1'b1;
      chunk_dec_wslot = free_wslot;
    end else if (do_idle) begin
      chunk_dec       = 1'b1;
      chunk_dec_wslot = wslot(idle_rewind);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= '0;
      error_q         <= '0;
      irq_enable_q    <= '0;
      drain_q         <= '0;
      base_low_set_q  <= '0;
      base_high_set_q <= '0;
      wb_busy_q       <= '0;
      wb_check_q      <= '0;
      wb_expired_q    <= '0;
      wb_armed_q      <= '0;
      idle_req_q      <= '0;
      idle_hold_q     <= '0;
      borrowed_q      <= '0;
      for (int i = 0; i < NUM_RINGS; i++) begin
        vector_q[i]      <= '0;
        size_log_q[i]    <= '0;
        tail_q[i]        <= '0;
        fetch_q[i]       <= '0;
        ready_q[i]       <= '0;
        handout_q[i]     <= '0;
        head_q[i]        <= '0;
        chunk_valid_q[i] <= '0;
        chunk_count_q[i] <= '0;
        read_count_q[i]  <= '0;
        wb_stamp_q[i]    <= '0;
        idle_stamp_q[i]  <= '0;
        done_count_q[i]  <= '0;
      end
    end else if (clear_all) begin
      enable_q        <= '0;
      error_q         <= '0;
      irq_enable_q    <= '0;
      drain_q         <= '0;
      base_low_set_q  <= '0;
      base_high_set_q <= '0;
      wb_busy_q       <= '0;
      wb_check_q      <= '0;
      wb_expired_q    <= '0;
      wb_armed_q      <= '0;
      idle_req_q      <= '0;
      idle_hold_q     <= '0;
      borrowed_q      <= '0;
      for (int i = 0; i < NUM_RINGS; i++) begin
        vector_q[i]      <= '0;
        size_log_q[i]    <= '0;
        tail_q[i]        <= '0;
        fetch_q[i]       <= '0;
        ready_q[i]       <= '0;
        handout_q[i]     <= '0;
        head_q[i]        <= '0;
        chunk_valid_q[i] <= '0;
        chunk_count_q[i] <= '0;
        read_count_q[i]  <= '0;
        done_count_q[i]  <= '0;
      end
    end else begin

      // Side inputs: done intake, writeback idle, timer scan
      idle_req_q   <= (idle_req_q | scan_idle) & ~(idle_take ? (NUM_RINGS'(1) << idle_pick) : '0);
      wb_expired_q <= wb_expired_q | scan_expire;
      wb_armed_q   <= wb_armed_q & ~scan_expire;
      wb_check_q   <= (wb_check_q | scan_expire) & ~(wb_take ? (NUM_RINGS'(1) << wb_pick) : '0);
      if (done_check_valid) wb_check_q[done_check_ring] <= 1'b1;
      if (done_arm_valid && !wb_armed_q[done_arm_ring]) begin
        wb_armed_q[done_arm_ring] <= 1'b1;
        wb_stamp_q[done_arm_ring] <= now_q[15:0];
      end
      if (done_arm_valid && !(do_commit && done_arm_ring == r)) begin
        done_count_q[done_arm_ring] <= done_count_q[done_arm_ring] + 1'b1;
      end
      if (wb_idle_valid) wb_busy_q[wb_idle_ring] <= 1'b0;

      // Chunk accounting
      if (chunk_inc) begin
        chunk_valid_q[r][fetch_wslot] <= 1'b1;
        chunk_count_q[r]              <= chunk_count_q[r] + 1'b1;
        if (chunk_count_q[r] != '0) borrowed_q <= borrowed_q + 1'b1;
      end
      if (chunk_dec) begin
        chunk_valid_q[r][chunk_dec_wslot] <= 1'b0;
        chunk_count_q[r]                  <= chunk_count_q[r] - 1'b1;
        if (chunk_count_q[r] >= COUNT_W'(2)) borrowed_q <= borrowed_q - 1'b1;
      end

      // Register writes
      if (do_reg_ring && op_q.reg_op.write) begin
        case (op_q.reg_op.field[1:0])
          2'd0: begin
            if (!enable_q[r]) begin
              if (op_q.reg_op.dw_enable[0]) base_low_set_q[r] <= 1'b1;
              if (op_q.reg_op.dw_enable[1]) base_high_set_q[r] <= 1'b1;
            end
          end
          2'd1: begin
            if (op_q.reg_op.dw_enable[0]) begin
              vector_q[r]     <= op_q.reg_op.wdata[CTRL_VECTOR_LSB+:VECTOR_W];
              irq_enable_q[r] <= op_q.reg_op.wdata[CTRL_IRQ_ENABLE];
              if (!enable_q[r]) size_log_q[r] <= size_written;
            end
          end
          2'd3: begin
            if (enable_q[r] && op_q.reg_op.dw_enable[0]) begin
              tail_q[r] <= op_q.reg_op.wdata[RING_INDEX_W-1:0] & mask;
            end
          end
          default: ;
        endcase
      end
      if (do_disable) enable_q[r] <= 1'b0;

      // Enable and reset clear the ring's progress
      if (do_enable || do_reset) begin
        enable_q[r]     <= do_enable;
        error_q[r]      <= 1'b0;
        tail_q[r]       <= '0;
        fetch_q[r]      <= '0;
        ready_q[r]      <= '0;
        handout_q[r]    <= '0;
        head_q[r]       <= '0;
        read_count_q[r] <= '0;
        drain_q[r]      <= chunk_count_q[r] != '0;
        wb_busy_q[r]    <= 1'b0;
        wb_check_q[r]   <= 1'b0;
        wb_expired_q[r] <= 1'b0;
        wb_armed_q[r]   <= 1'b0;
        done_count_q[r] <= '0;
        idle_stamp_q[r] <= now_q[19:4];
        idle_hold_q[r]  <= 1'b0;
      end

      if (do_handout || do_push) begin
        handout_q[r]    <= (handout_q[r] + 1'b1) & mask;
        idle_stamp_q[r] <= now_q[19:4];
        idle_hold_q[r]  <= 1'b0;
      end

      if (do_fetch) begin
        fetch_q[r]      <= fetch_next;
        read_count_q[r] <= read_count_q[r] + 1'b1;
      end

      if (do_retire) begin
        ready_q[r]      <= op_q.finish;
        read_count_q[r] <= read_count_q[r] - 1'b1;
        if (op_q.error) error_q[r] <= 1'b1;
      end

      if (do_wbcheck) wb_busy_q[r] <= 1'b1;

      if (op_valid_q && op_q.kind == OP_WBCOMMIT && op_q.error) begin
        error_q[r]   <= 1'b1;
        wb_busy_q[r] <= 1'b0;
      end

      if (do_commit) begin
        head_q[r] <= head_next;
        wb_busy_q[r] <= 1'b0;
        wb_expired_q[r] <= 1'b0;
        // Completions left over restart the timer now, which is never early
        done_count_q[r] <= done_count_q[r] - 7'(op_q.count)
                         + 7'(done_arm_valid && done_arm_ring == r);
        if (done_count_q[r] != 7'(op_q.count) || (done_arm_valid && done_arm_ring == r)) begin
          wb_check_q[r] <= 1'b1;
          wb_armed_q[r] <= 1'b1;
          wb_stamp_q[r] <= now_q[15:0];
        end else begin
          wb_armed_q[r] <= 1'b0;
        end
      end

      if (do_free && !free_found) drain_q[r] <= 1'b0;

      // A ring that gave chunks back borrows again only after a hand-out
      if (do_idle) begin
        fetch_q[r]     <= idle_rewind;
        ready_q[r]     <= idle_rewind;
        idle_hold_q[r] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage 2 record
  // ===========================================================================

  stage_t stage_next;

  always_comb begin
    stage_next            = '0;
    stage_next.kind       = op_q.kind;
    stage_next.ring       = r;
    stage_next.func       = owner[r];
    stage_next.ctx        = op_q.ctx;
    stage_next.entry      = op_q.entry;
    stage_next.slot       = op_q.slot;
    stage_next.record     = op_q.record;
    stage_next.vector     = vector_q[r];
    stage_next.expired    = wb_expired_q[r];
    stage_next.result     = handout_result;
    stage_next.index      = handout_q[r];
    stage_next.count      = op_q.count;
    stage_next.chunk      = op_q.chunk;
    stage_next.wake_start = op_q.finish;
    case (op_q.kind)
      OP_REG: begin
        stage_next.act = !op_q.reg_op.write;
        case (op_q.reg_op.kind)
          REG_RING: begin
            case (op_q.reg_op.field[1:0])
              2'd0: begin
                stage_next.need_base      = 1'b1;
                stage_next.read_base_low  = base_low_set_q[r];
                stage_next.read_base_high = base_high_set_q[r];
              end
              2'd1:    stage_next.rdata = ctrl_word;
              2'd2:    stage_next.rdata = 64'(head_q[r]);
              default: stage_next.rdata = 64'(tail_q[r]);
            endcase
          end
          REG_QMAP: begin
            stage_next.rdata[FUNC_W-1:0]                    = qmap[op_q.reg_op.pair].func;
            stage_next.rdata[QMAP_LOCAL_LSB+:LOCAL_QUEUE_W] = qmap[op_q.reg_op.pair].local_queue;
            stage_next.rdata[QMAP_VALID]                    = qmap[op_q.reg_op.pair].valid;
          end
          REG_WBT:   stage_next.rdata = 64'(wb_timer);
          REG_IDLET: stage_next.rdata = 64'(idle_timer);
          default:   stage_next.rdata = '0;
        endcase
      end
      OP_HANDOUT: stage_next.act = 1'b1;
      OP_TXPUSH:  stage_next.act = do_push;
      OP_FETCH: begin
        stage_next.act            = do_fetch;
        stage_next.index          = fetch_q[r];
        stage_next.count          = fetch_count;
        stage_next.chunk          = pool_id;
        stage_next.chunk_known    = fetch_alloc;
        stage_next.wake_start     = fetch_next;
        stage_next.need_base      = 1'b1;
        stage_next.read_base_low  = base_low_set_q[r];
        stage_next.read_base_high = base_high_set_q[r];
      end
      OP_RETIRE:  stage_next.act = do_retire;
      OP_WBCHECK: begin
        stage_next.act = do_wbcheck;
        stage_next.index = head_q[r];
        stage_next.count          = 4'(((handout_q[r] - head_q[r]) & mask) > 12'd8 ? 12'd8
                                       : ((handout_q[r] - head_q[r]) & mask));
        stage_next.need_base = 1'b1;
        stage_next.read_base_low = base_low_set_q[r];
        stage_next.read_base_high = base_high_set_q[r];
      end
      OP_WBCOMMIT: begin
        stage_next.act         = do_commit && commit_frees;
        stage_next.free_chunk  = do_commit && commit_frees;
        stage_next.chunk_known = 1'b1;
      end
      OP_FREE: begin
        stage_next.act        = do_free && free_found;
        stage_next.free_chunk = do_free && free_found;
        stage_next.index      = {6'd0, free_wslot, 3'd0};
      end
      OP_IDLE: begin
        stage_next.act        = do_idle;
        stage_next.free_chunk = do_idle;
        stage_next.index      = idle_rewind;
      end
      default:    ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= op_valid_q && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    stage2 <= stage_next;
  end

  // ===========================================================================
  // Activity for the quiesce acknowledge
  // ===========================================================================

  always_comb begin
    pipe_func_busy = '0;
    if (op_valid_q) pipe_func_busy[owner[r]] = 1'b1;
    if (op_next_valid) pipe_func_busy[owner[op_next.ring]] = 1'b1;
  end

  assign slot_take_ring  = op_next.ring;
  assign slot_take_func  = owner[op_next.ring];

  assign pipe_reset_busy = op_valid_q && (op_q.kind == OP_RESET || op_q.kind == OP_FREE);

endmodule
