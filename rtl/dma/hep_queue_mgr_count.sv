// =============================================================================
// hep_queue_mgr_count.sv : outcome counts of RX frames at their writeback
// =============================================================================

module hep_queue_mgr_count
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int PAIRS = NUM_QUEUE_PAIRS
) (
  input logic clk,
  input logic rst_n,
  input logic clear_all,

  // Frames reported with status 0, and the outcomes of their writebacks
  input logic                   rx_ok_valid,
  // An RX ring number is its pair, and a commit's ring state is not used
  /* verilator lint_off UNUSEDSIGNAL */
  input logic    [  RING_W-1:0] rx_ok_ring,
  /* verilator lint_on UNUSEDSIGNAL */
  input qmap_t                  qmap       [PAIRS],
  input logic                   commit_taken,
  /* verilator lint_off UNUSEDSIGNAL */
  input commit_t                commit,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                  commit_room,

  // Frames of a quiesced function whose writeback will never be sent
  input logic [NUM_FUNC-1:0] flush_allow,

  // Functions whose reset is acknowledged
  input logic [NUM_FUNC-1:0] count_block,

  // Counter unit
  output logic         qmgr_stats_count_valid,
  output count_batch_t qmgr_stats_count,
  input  logic         stats_qmgr_count_ready,

  output logic [NUM_FUNC-1:0] held_busy,
  output logic                count_busy,
  output logic                count_path_busy
);

  localparam int PAIR_W = $clog2(PAIRS);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // ===========================================================================
  // Reported and committed frames
  // ===========================================================================
  // Both are registered before they reach the held counts, which keeps the
  // function decodes off the select and report paths.

  logic                inc_valid_q;
  logic [  FUNC_W-1:0] inc_func_q;
  logic                dec_valid_q;
  logic [  FUNC_W-1:0] dec_func_q;
  logic [         3:0] dec_amount_q;
  counter_e            dec_outcome_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q <= 1'b0;
      dec_valid_q <= 1'b0;
    end else begin
      inc_valid_q <= rx_ok_valid && !clear_all;
      dec_valid_q <= commit_taken && commit.delivered != '0 && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_ok_valid) inc_func_q <= qmap[PAIR_W'(rx_ok_ring)].func;
    if (commit_taken) begin
      dec_func_q    <= commit.func;
      dec_amount_q  <= commit.delivered;
      dec_outcome_q <= commit.outcome;
    end
  end

  // ===========================================================================
  // Held counts
  // ===========================================================================
  // Frames of each function that are reported and have no outcome yet. A
  // function's count can reach every RX descriptor that its rings hold.

  logic [COUNT_AMOUNT_W-1:0] held_q      [NUM_FUNC];
  logic [     2**FUNC_W-1:0] block_padded;
  logic                      dec_push;
  logic [COUNT_AMOUNT_W-1:0] held_padded [2**FUNC_W];
  logic                      flush_valid_q;
  logic [        FUNC_W-1:0] flush_func_q;
  logic [COUNT_AMOUNT_W-1:0] flush_amount_q;
  logic                      flush_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) held_q[f] <= '0;
    end else if (clear_all) begin
      for (int f = 0; f < NUM_FUNC; f++) held_q[f] <= '0;
    end else begin
      // A commit of frames reported under another owner, which a change of
      // QMAP while the ring is busy can cause, stops the count at zero
      // instead of wrapping it. A function whose reset is acknowledged holds
      // no count, so none of it leaves until the acknowledge falls.
      for (int f = 0; f < NUM_FUNC; f++) begin
        logic [COUNT_AMOUNT_W:0] total;
        logic [COUNT_AMOUNT_W:0] sub;
        total = {1'b0, held_q[f]}
              + (COUNT_AMOUNT_W + 1)'(inc_valid_q && inc_func_q == FUNC_W'(f) && !count_block[f]);
        sub   = '0;
        if (dec_valid_q && dec_func_q == FUNC_W'(f)) sub = (COUNT_AMOUNT_W + 1)'(dec_amount_q);
        if (flush_push && flush_func_q == FUNC_W'(f)) sub = sub + {1'b0, flush_amount_q};
        held_q[f] <= (total < sub) ? '0 : COUNT_AMOUNT_W'(total - sub);
      end
    end
  end

  always_comb begin
    for (int f = 0; f < 2 ** FUNC_W; f++) held_padded[f] = '0;
    for (int f = 0; f < NUM_FUNC; f++) held_padded[f] = held_q[f];
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) held_busy[f] = held_q[f] != '0;
  end

  // ===========================================================================
  // Flush of a quiesced function
  // ===========================================================================
  // Once a quiescing function has nothing left in the unit, its held frames
  // will never be written back, and they are counted as VF disabled. The
  // request is taken from the counts of its own cycle, and the counts drop
  // only when it is queued, so a count is never flushed twice.

  logic [NUM_FUNC-1:0] flush_allow_q;
  logic [NUM_FUNC-1:0] flush_request;
  logic                flush_found;
  logic [  FUNC_W-1:0] flush_pick;

  // The unit's activity is registered before the pick, to keep its function
  // decodes off the held count select. Nothing of a quiesced function starts
  // in the unit, so the allow of the last cycle still holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_allow_q <= '0;
    end else begin
      flush_allow_q <= flush_allow & {NUM_FUNC{!clear_all}};
    end
  end

  assign flush_request = flush_allow_q & held_busy;

  always_comb begin
    flush_found = 1'b0;
    flush_pick  = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (flush_request[f]) begin
        flush_found = 1'b1;
        flush_pick  = FUNC_W'(f);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else if (clear_all) begin
      flush_valid_q <= 1'b0;
    end else if (flush_push) begin
      flush_valid_q <= 1'b0;
    end else if (!flush_valid_q) begin
      flush_valid_q <= flush_found;
    end
  end

  always_ff @(posedge clk) begin
    if (!flush_valid_q) begin
      flush_func_q   <= flush_pick;
      flush_amount_q <= held_padded[flush_pick];
    end
  end

  // ===========================================================================
  // Count queue
  // ===========================================================================
  // A commit is taken only while the queue has room for its count and one
  // flush, so its count is queued in the next cycle without a wait. A flush
  // waits for a cycle without a commit count.

  logic                     queue_push;
  logic                     queue_push_ready;
  count_batch_t             queue_push_data;
  logic                     queue_pop_valid;
  logic                     queue_pop;
  count_batch_t             queue_pop_data;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign block_padded = (2 ** FUNC_W)'(count_block);
  assign dec_push     = dec_valid_q && !block_padded[dec_func_q];
  assign flush_push   = flush_valid_q && !dec_valid_q && queue_push_ready;
  assign queue_push   = dec_push || flush_push;

  always_comb begin
    if (dec_valid_q) begin
      queue_push_data = '{func: dec_func_q, counter: dec_outcome_q, amount: COUNT_AMOUNT_W'(dec_amount_q)};
    end else begin
      queue_push_data = '{func: flush_func_q, counter: CNT_DROP_VF_DISABLED, amount: flush_amount_q};
    end
  end

  hep_fifo #(
    .WIDTH($bits(count_batch_t)),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_all),
    .push_valid_i(queue_push),
    .push_ready_o(queue_push_ready),
    .push_data_i (queue_push_data),
    .pop_valid_o (queue_pop_valid),
    .pop_ready_i (queue_pop),
    .pop_data_o  (queue_pop_data),
    .count_o     (queue_count)
  );

  assign commit_room = queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2) && !clear_all;

  // Counts leave through their own register
  assign queue_pop = queue_pop_valid && (!qmgr_stats_count_valid || stats_qmgr_count_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qmgr_stats_count_valid <= 1'b0;
    end else if (queue_pop) begin
      qmgr_stats_count_valid <= 1'b1;
    end else if (stats_qmgr_count_ready) begin
      qmgr_stats_count_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) qmgr_stats_count <= queue_pop_data;
  end

  assign count_busy = inc_valid_q || dec_valid_q || flush_valid_q || queue_count != '0
                   || qmgr_stats_count_valid;

  // Counts queued and not yet taken by the counter unit
  assign count_path_busy = dec_valid_q || queue_count != '0 || qmgr_stats_count_valid;

endmodule
