// =============================================================================
// hep_flow_table_engine.sv : flow commands, cuckoo moves and sweep
// =============================================================================

module hep_flow_table_engine
  import hep_pkg::*;
  import hep_flow_table_pkg::*;
#(
  parameter  int BUCKETS  = FLOW_BUCKETS,
  localparam int BUCKET_W = $clog2(BUCKETS)
) (
  input logic clk,
  input logic rst_n,
  input logic [NUM_FUNC-1:0] cfg_reset_req,
  input logic [NUM_FUNC-1:0] func_reset,
  input logic [NUM_FUNC-1:0] func_enable,
  output logic [NUM_FUNC-1:0] flow_cfg_reset_ack,
  output logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] func_gen,
  output logic [NUM_FUNC-1:0] func_clear,
  input logic regs_engine_cmd_valid,
  input flow_cmd_t regs_engine_cmd,
  input logic [$clog2(FLOW_CMD_DEPTH+1)-1:0] regs_engine_cmd_count,
  output logic engine_regs_cmd_pop,
  output logic engine_regs_result_valid,
  output flow_result_rec_t engine_regs_result,
  output logic engine_busy,
  output logic engine_store_req,
  output logic engine_store_write,
  output logic [1:0][BUCKET_W-1:0] engine_store_bucket,
  output logic [1:0][BUCKET_W-1:0] engine_store_read_bucket,
  output logic [7:0] engine_store_way_mask,
  output flow_entry_t engine_store_entry,
  output flow_key_t engine_store_key,
  output logic [2:0] engine_store_capture_way,
  input logic store_engine_grant,
  input logic [7:0] store_engine_match_s5,
  input logic [7:0] store_engine_stale_s5,
  input logic [7:0] store_engine_occupied_s5,
  input logic [7:0][BUCKET_W-1:0] store_engine_alt_s5,
  input flow_entry_t store_engine_entry_s5,
  output logic engine_store_clear,
  output logic engine_store_query,
  output logic [7:0][BUCKET_W-1:0] engine_store_query_bucket,
  input logic [7:0][FLOW_WAYS-1:0] store_engine_query_occupied
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int WAY_W = $clog2(FLOW_WAYS);
  localparam int SWEEP_BURST = 8;
  localparam int SWEEP_BURST_W = $clog2(SWEEP_BURST + 1);
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(BUCKETS - 1);

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [WAY_W-1:0] way_t;

  typedef enum logic [3:0] {
    ENG_IDLE,
    ENG_CHECK,
    ENG_HASH,
    ENG_READ,
    ENG_READ_WAIT,
    ENG_EVAL,
    ENG_WRITE,
    ENG_RESULT,
    ENG_FLUSH,
    ENG_QUERY
  } engine_state_e;

  // What the current read or write belongs to
  typedef enum logic [2:0] {
    PHASE_ROOT,
    PHASE_LEVEL2,
    PHASE_LEVEL3,
    PHASE_MOVE,
    PHASE_FINAL,
    PHASE_SWEEP
  } engine_phase_e;

  // Generation of a function, read by index from the array padded to every
  // function number; the padding reads 0
  function automatic logic [FLOW_GEN_W-1:0] gen_of(logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] gens,
                                                   logic [FUNC_W-1:0] func);
    logic [2**FUNC_W-1:0][FLOW_GEN_W-1:0] padded;
    padded = (2 ** FUNC_W * FLOW_GEN_W)'(gens);
    return padded[func];
  endfunction

  function automatic logic func_enabled(logic [NUM_FUNC-1:0] enable, logic [FUNC_W-1:0] func);
    logic [2**FUNC_W-1:0] padded;
    padded = (2 ** FUNC_W)'(enable);
    return padded[func];
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  engine_state_e                                     state_q;
  engine_phase_e                                     phase_q;
  logic                                              cmd_active_q;
  flow_cmd_t                                         cmd_q;
  flow_result_e                                      result_q;

  bucket_t       [1:0]                               root_bucket_q;
  bucket_t       [1:0][FLOW_WAYS-1:0]                alt1_q;
  bucket_t       [1:0][FLOW_WAYS-1:0][FLOW_WAYS-1:0] alt2_q;
  way_t                                              level_a_q;
  way_t                                              level_b_q;

  logic                                              path_side_q;
  way_t                                              path_a_q;
  way_t                                              path_b_q;
  way_t                                              path_c_q;
  logic          [1:0]                               path_depth_q;
  logic                                              free_side_q;
  bucket_t                                           free_bucket_q;
  logic          [1:0]                               move_q;

  bucket_t       [1:0]                               read_bucket_q;
  logic          [2:0]                               capture_way_q;
  bucket_t       [1:0]                               write_bucket_q;
  logic          [7:0]                               write_mask_q;
  flow_entry_t                                       write_entry_q;

  logic                                              sweep_active_q;
  bucket_t                                           sweep_bucket_q;

  logic                                              flr;
  logic                                              flush_done;
  logic                                              cmd_stale;
  logic                                              cmd_denied;
  logic                                              result_stale;

  assign flr = func_reset[PF_FUNC];

  // ===========================================================================
  // Command hash
  // ===========================================================================

  logic    hash_valid;
  bucket_t hash_bucket0;
  bucket_t hash_bucket1;

  hep_flow_table_hash #(
    .BUCKET_W(BUCKET_W)
  ) u_hash (
    .clk            (clk),
    .rst_n          (rst_n),
    .key_valid_s0   (state_q == ENG_CHECK),
    .key_s0         (cmd_q.key),
    .bucket_valid_s2(hash_valid),
    .bucket0_s2     (hash_bucket0),
    .bucket1_s2     (hash_bucket1)
  );

  // ===========================================================================
  // Path search
  // ===========================================================================

  // Query port p < 4 tests a bucket of sub-table 0 and p >= 4 one of
  // sub-table 1. A read of one bucket per sub-table yields the alternates of
  // its eight entries, and each is tested in the other sub-table.
  logic                 free_found;
  logic [          2:0] free_port;
  logic                 found_side;
  way_t                 found_way;
  logic [FLOW_WAYS-1:0] free_occupied;
  logic [          7:0] root_free_ways;
  logic [          2:0] root_free_way;
  logic [          2:0] match_way;
  way_t                 dest_free_way;

  always_comb begin
    for (int p = 0; p < 8; p++) begin
      engine_store_query_bucket[p] = (p < FLOW_WAYS) ? store_engine_alt_s5[p+FLOW_WAYS] :
                                                       store_engine_alt_s5[p-FLOW_WAYS];
    end
    if (phase_q == PHASE_MOVE) begin
      engine_store_query_bucket[0]         = free_bucket_q;
      engine_store_query_bucket[FLOW_WAYS] = free_bucket_q;
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_port  = '0;
    for (int p = 7; p >= 0; p--) begin
      if (!(&store_engine_query_occupied[p])) begin
        free_found = 1'b1;
        free_port  = 3'(p);
      end
    end
    // Entries read from sub-table 0 answer on the upper ports. At level 2 the
    // sub-table 0 bucket is the alternate of a root entry of sub-table 1.
    found_side = !free_port[2] ^ (phase_q == PHASE_LEVEL2);
    found_way  = free_port[WAY_W-1:0];
  end

  always_comb begin
    root_free_ways = ~store_engine_occupied_s5;
    root_free_way  = '0;
    match_way      = '0;
    for (int i = 7; i >= 0; i--) begin
      if (root_free_ways[i]) begin
        root_free_way = 3'(i);
      end
      if (store_engine_match_s5[i]) begin
        match_way = 3'(i);
      end
    end
    free_occupied = store_engine_query_occupied[free_side_q?FLOW_WAYS : 0];
    dest_free_way = '0;
    for (int w = FLOW_WAYS - 1; w >= 0; w--) begin
      if (!free_occupied[w]) begin
        dest_free_way = WAY_W'(w);
      end
    end
  end

  flow_entry_t cmd_entry;

  assign cmd_entry.valid      = 1'b1;
  assign cmd_entry.gen        = cmd_q.stamp;
  assign cmd_entry.key        = cmd_q.key;
  assign cmd_entry.action     = cmd_q.action;
  assign cmd_entry.alt_bucket = '0;

  function automatic flow_entry_t new_entry(flow_entry_t entry, bucket_t alt);
    flow_entry_t result;
    result            = entry;
    result.alt_bucket = FLOW_BUCKET_W'(alt);
    return result;
  endfunction

  // Location of path step k: side, bucket and way
  bucket_t move_bucket;
  logic    next_side;
  bucket_t next_bucket;
  way_t    next_way;

  function automatic logic step_side(logic side, logic [1:0] k);
    return side ^ (k == 2'd1);
  endfunction

  always_comb begin
    next_side   = step_side(path_side_q, move_q + 2'd1);
    move_bucket = root_bucket_q[path_side_q];
    next_bucket = alt1_q[path_side_q][path_a_q];
    next_way    = path_b_q;
    case (move_q)
      2'd1: begin
        move_bucket = alt1_q[path_side_q][path_a_q];
        next_bucket = alt2_q[path_side_q][path_a_q][path_b_q];
        next_way    = path_c_q;
      end
      2'd2: begin
        move_bucket = alt2_q[path_side_q][path_a_q][path_b_q];
      end
      default: ;
    endcase
    if (move_q == path_depth_q - 2'd1) begin
      next_side   = free_side_q;
      next_bucket = free_bucket_q;
      next_way    = dest_free_way;
    end
  end

  // ===========================================================================
  // Engine state machine
  // ===========================================================================

  logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] gen_q;

  assign cmd_stale = (int'(cmd_q.key.func) < NUM_FUNC) && (cmd_q.stamp != gen_of(
    gen_q, cmd_q.key.func
  ));
  assign cmd_denied = !func_enabled(func_enable, cmd_q.key.func);
  assign result_stale = cmd_stale;
  assign flush_done = (state_q == ENG_FLUSH) && (regs_engine_cmd_count == '0);

  logic                     sweep_start;
  logic                     sweep_advance;
  logic                     sweep_needed;
  logic                     sweep_turn;

  // After each command the sweep takes SWEEP_BURST buckets ahead of the
  // commands waiting, so that a steady stream of commands cannot hold a
  // pass open, and a pass ends within its stated bound.
  logic [SWEEP_BURST_W-1:0] sweep_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_owed_q <= '0;
    end else if ((state_q == ENG_IDLE) && !sweep_turn && regs_engine_cmd_valid) begin
      sweep_owed_q <= SWEEP_BURST_W'(SWEEP_BURST);
    end else if (sweep_advance && (sweep_owed_q != '0)) begin
      sweep_owed_q <= sweep_owed_q - 1'b1;
    end
  end

  assign sweep_turn = sweep_active_q && (!regs_engine_cmd_valid || (sweep_owed_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ENG_IDLE;
      phase_q        <= PHASE_ROOT;
      cmd_active_q   <= 1'b0;
      sweep_active_q <= 1'b0;
      sweep_bucket_q <= '0;
      move_q         <= '0;
      level_a_q      <= '0;
      level_b_q      <= '0;
      path_depth_q   <= '0;
    end else if (flr && (state_q != ENG_FLUSH)) begin
      state_q        <= ENG_FLUSH;
      cmd_active_q   <= 1'b0;
      sweep_active_q <= 1'b0;
    end else begin
      case (state_q)
        ENG_IDLE: begin
          if (sweep_turn) begin
            state_q <= ENG_READ;
            phase_q <= PHASE_SWEEP;
          end else if (regs_engine_cmd_valid) begin
            state_q      <= ENG_CHECK;
            cmd_active_q <= 1'b1;
          end
          if (sweep_start) begin
            sweep_active_q <= 1'b1;
            sweep_bucket_q <= '0;
          end
        end

        ENG_CHECK: begin
          if (cmd_stale) begin
            state_q      <= ENG_IDLE;
            cmd_active_q <= 1'b0;
          end else if (cmd_denied) begin
            state_q <= ENG_RESULT;
          end else begin
            state_q <= ENG_HASH;
          end
        end

        ENG_HASH: begin
          if (hash_valid) begin
            state_q <= ENG_READ;
            phase_q <= PHASE_ROOT;
          end
        end

        ENG_READ: begin
          if (store_engine_grant) begin
            state_q <= ENG_READ_WAIT;
          end
        end

        // A sweep read needs no free-way query
        ENG_READ_WAIT: state_q <= (phase_q == PHASE_SWEEP) ? ENG_EVAL : ENG_QUERY;

        ENG_QUERY: state_q <= ENG_EVAL;

        ENG_EVAL: begin
          case (phase_q)
            PHASE_ROOT: begin
              if (|store_engine_match_s5) begin
                state_q <= ENG_WRITE;
                phase_q <= PHASE_FINAL;
              end else if (cmd_q.op == FLOW_OP_DELETE) begin
                state_q <= ENG_RESULT;
              end else if (|root_free_ways) begin
                state_q <= ENG_WRITE;
                phase_q <= PHASE_FINAL;
              end else if (free_found) begin
                state_q      <= ENG_READ;
                phase_q      <= PHASE_MOVE;
                move_q       <= 2'd0;
                path_depth_q <= 2'd1;
              end else begin
                state_q   <= ENG_READ;
                phase_q   <= PHASE_LEVEL2;
                level_a_q <= '0;
              end
            end
            PHASE_LEVEL2: begin
              if (free_found) begin
                state_q      <= ENG_READ;
                phase_q      <= PHASE_MOVE;
                move_q       <= 2'd1;
                path_depth_q <= 2'd2;
              end else if (level_a_q != '1) begin
                state_q   <= ENG_READ;
                level_a_q <= level_a_q + 1'b1;
              end else begin
                state_q   <= ENG_READ;
                phase_q   <= PHASE_LEVEL3;
                level_a_q <= '0;
                level_b_q <= '0;
              end
            end
            PHASE_LEVEL3: begin
              if (free_found) begin
                state_q      <= ENG_READ;
                phase_q      <= PHASE_MOVE;
                move_q       <= 2'd2;
                path_depth_q <= 2'd3;
              end else if ((level_a_q == '1) && (level_b_q == '1)) begin
                state_q <= ENG_RESULT;
              end else begin
                state_q   <= ENG_READ;
                level_b_q <= level_b_q + 1'b1;
                if (level_b_q == '1) begin
                  level_a_q <= level_a_q + 1'b1;
                end
              end
            end
            PHASE_MOVE: state_q <= ENG_WRITE;
            default: begin
              // Sweep
              if (|store_engine_stale_s5) begin
                state_q <= ENG_WRITE;
              end else begin
                state_q <= ENG_IDLE;
              end
            end
          endcase
        end

        ENG_WRITE: begin
          if (store_engine_grant) begin
            case (phase_q)
              PHASE_MOVE: begin
                state_q <= ENG_READ;
                if (move_q == 2'd0) begin
                  state_q <= ENG_WRITE;
                  phase_q <= PHASE_FINAL;
                end else begin
                  move_q <= move_q - 2'd1;
                end
              end
              PHASE_SWEEP: state_q <= ENG_IDLE;
              default:     state_q <= ENG_RESULT;
            endcase
          end
        end

        ENG_RESULT: begin
          state_q      <= ENG_IDLE;
          cmd_active_q <= 1'b0;
        end

        ENG_FLUSH: begin
          if (!flr) begin
            state_q <= ENG_IDLE;
          end
        end

        default: state_q <= ENG_IDLE;
      endcase

      if (sweep_advance) begin
        sweep_bucket_q <= sweep_bucket_q + 1'b1;
        if (sweep_bucket_q == LAST_BUCKET) begin
          sweep_active_q <= 1'b0;
        end
      end
    end
  end

  assign sweep_start = (state_q == ENG_IDLE) && !sweep_active_q && sweep_needed && !flr;
  assign sweep_advance = !flr && (phase_q == PHASE_SWEEP) &&
                         (((state_q == ENG_EVAL) && !(|store_engine_stale_s5)) ||
                          ((state_q == ENG_WRITE) && store_engine_grant));

  // ===========================================================================
  // Command, path and access registers
  // ===========================================================================

  assign engine_regs_cmd_pop = ((state_q == ENG_IDLE) && !flr && !sweep_turn) ||
      (state_q == ENG_FLUSH);

  always_ff @(posedge clk) begin
    if ((state_q == ENG_IDLE) && !sweep_turn && regs_engine_cmd_valid) begin
      cmd_q <= regs_engine_cmd;
    end

    if (state_q == ENG_CHECK) begin
      result_q <= FLOW_RES_DENIED;
    end

    if ((state_q == ENG_HASH) && hash_valid) begin
      root_bucket_q <= {hash_bucket1, hash_bucket0};
      read_bucket_q <= {hash_bucket1, hash_bucket0};
    end

    if ((state_q == ENG_IDLE) && sweep_turn) begin
      read_bucket_q <= {sweep_bucket_q, sweep_bucket_q};
    end

    if (state_q == ENG_EVAL) begin
      case (phase_q)
        PHASE_ROOT: begin
          for (int w = 0; w < FLOW_WAYS; w++) begin
            alt1_q[0][w] <= store_engine_alt_s5[w];
            alt1_q[1][w] <= store_engine_alt_s5[FLOW_WAYS+w];
          end
          write_bucket_q <= root_bucket_q;
          if (|store_engine_match_s5) begin
            write_mask_q <= 8'(1) << match_way;
            write_entry_q <= (cmd_q.op == FLOW_OP_DELETE) ? '0 : new_entry(
              cmd_entry, root_bucket_q[!match_way[2]]
            );
            result_q <= (cmd_q.op == FLOW_OP_DELETE) ? FLOW_RES_DELETED : FLOW_RES_UPDATED;
          end else if (cmd_q.op == FLOW_OP_DELETE) begin
            result_q <= FLOW_RES_NOT_FOUND;
          end else if (|root_free_ways) begin
            write_mask_q  <= 8'(1) << root_free_way;
            write_entry_q <= new_entry(cmd_entry, root_bucket_q[!root_free_way[2]]);
            result_q      <= FLOW_RES_INSERTED;
          end else if (free_found) begin
            path_side_q   <= found_side;
            path_a_q      <= found_way;
            free_side_q   <= free_port[2];
            free_bucket_q <= engine_store_query_bucket[free_port];
            read_bucket_q <= {2{root_bucket_q[found_side]}};
            capture_way_q <= {found_side, found_way};
          end else begin
            read_bucket_q <= {store_engine_alt_s5[0], store_engine_alt_s5[FLOW_WAYS]};
          end
        end
        PHASE_LEVEL2: begin
          for (int w = 0; w < FLOW_WAYS; w++) begin
            alt2_q[0][level_a_q][w] <= store_engine_alt_s5[FLOW_WAYS+w];
            alt2_q[1][level_a_q][w] <= store_engine_alt_s5[w];
          end
          if (free_found) begin
            path_side_q   <= found_side;
            path_a_q      <= level_a_q;
            path_b_q      <= found_way;
            free_side_q   <= free_port[2];
            free_bucket_q <= engine_store_query_bucket[free_port];
            read_bucket_q <= {2{alt1_q[found_side][level_a_q]}};
            capture_way_q <= {!found_side, found_way};
          end else if (level_a_q != '1) begin
            read_bucket_q <= {alt1_q[0][level_a_q+1'b1], alt1_q[1][level_a_q+1'b1]};
          end else begin
            read_bucket_q <= {alt2_q[1][0][0], alt2_q[0][0][0]};
          end
        end
        PHASE_LEVEL3: begin
          if (free_found) begin
            path_side_q   <= found_side;
            path_a_q      <= level_a_q;
            path_b_q      <= level_b_q;
            path_c_q      <= found_way;
            free_side_q   <= free_port[2];
            free_bucket_q <= engine_store_query_bucket[free_port];
            read_bucket_q <= {2{alt2_q[found_side][level_a_q][level_b_q]}};
            capture_way_q <= {found_side, found_way};
          end else begin
            result_q <= FLOW_RES_FULL;
            if (level_b_q == '1) begin
              read_bucket_q <= {alt2_q[1][level_a_q+1'b1][0], alt2_q[0][level_a_q+1'b1][0]};
            end else begin
              read_bucket_q <= {
                alt2_q[1][level_a_q][level_b_q+1'b1], alt2_q[0][level_a_q][level_b_q+1'b1]
              };
            end
          end
        end
        PHASE_MOVE: begin
          // A stale entry is dropped rather than copied, because its copy
          // could land in a bucket that the sweep has already passed
          write_entry_q            <= store_engine_entry_s5;
          write_entry_q.valid      <= !store_engine_stale_s5[capture_way_q];
          write_entry_q.alt_bucket <= FLOW_BUCKET_W'(move_bucket);
          write_bucket_q           <= {2{next_bucket}};
          write_mask_q             <= 8'(1) << {next_side, next_way};
        end
        default: begin
          write_bucket_q <= {sweep_bucket_q, sweep_bucket_q};
          write_mask_q   <= store_engine_stale_s5;
          write_entry_q  <= '0;
        end
      endcase
    end

    if ((state_q == ENG_WRITE) && store_engine_grant && (phase_q == PHASE_MOVE)) begin
      if (move_q == 2'd0) begin
        write_bucket_q <= root_bucket_q;
        write_mask_q   <= 8'(1) << {path_side_q, path_a_q};
        write_entry_q  <= new_entry(cmd_entry, root_bucket_q[!path_side_q]);
        result_q       <= FLOW_RES_INSERTED;
      end else begin
        read_bucket_q <= {2{next_bucket_prev(move_q)}};
        capture_way_q <= {step_side(path_side_q, move_q - 2'd1), way_prev(move_q)};
      end
    end
  end

  // Bucket and way of path step k - 1
  function automatic bucket_t next_bucket_prev(logic [1:0] k);
    return (k == 2'd2) ? alt1_q[path_side_q][path_a_q] : root_bucket_q[path_side_q];
  endfunction

  function automatic way_t way_prev(logic [1:0] k);
    return (k == 2'd2) ? path_b_q : path_a_q;
  endfunction

  // ===========================================================================
  // Store access
  // ===========================================================================

  assign engine_store_req          = (state_q == ENG_READ) || (state_q == ENG_WRITE);
  assign engine_store_write        = (state_q == ENG_WRITE);
  assign engine_store_bucket       = (state_q == ENG_WRITE) ? write_bucket_q : read_bucket_q;
  assign engine_store_read_bucket  = read_bucket_q;
  assign engine_store_way_mask     = write_mask_q;
  assign engine_store_entry        = write_entry_q;
  assign engine_store_key          = cmd_q.key;
  assign engine_store_capture_way  = capture_way_q;
  assign engine_store_clear        = (state_q == ENG_FLUSH);
  assign engine_store_query        = (state_q == ENG_QUERY);

  // ===========================================================================
  // Results
  // ===========================================================================

  assign engine_regs_result_valid  = (state_q == ENG_RESULT) && !result_stale;
  assign engine_regs_result.issuer = cmd_q.issuer;
  assign engine_regs_result.result = result_q;
  assign engine_regs_result.cookie = cmd_q.cookie;

  // ===========================================================================
  // Generations and function resets
  // ===========================================================================

  logic sweep_urgent;

  hep_flow_table_gen u_gen (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_reset_req          (cfg_reset_req),
    .func_reset             (func_reset),
    .flow_cfg_reset_ack     (flow_cfg_reset_ack),
    .engine_gen_sweep_start (sweep_start),
    .engine_gen_pass_end    (sweep_advance && (sweep_bucket_q == LAST_BUCKET)),
    .engine_gen_flush       (state_q == ENG_FLUSH),
    .engine_gen_flush_done  (flush_done),
    .gen_engine_gen         (gen_q),
    .gen_engine_sweep_needed(sweep_needed),
    .gen_engine_sweep_urgent(sweep_urgent),
    .func_clear             (func_clear)
  );

  assign func_gen    = gen_q;
  assign engine_busy = cmd_active_q || regs_engine_cmd_valid || sweep_active_q || sweep_urgent;

endmodule
