// =============================================================================
// hep_cpl_tracker_alloc.sv : tag grants, TX share and TX line pairs
// =============================================================================

module hep_cpl_tracker_alloc
  import hep_pkg::*;
  import hep_cpl_tracker_pkg::*;
#(
  parameter  int TX_TAGS   = 80,
  parameter  int DESC_TAGS = 32,
  parameter  int WALK_TAGS = 16,
  parameter  int TX_PAIRS  = 232,
  parameter  int TX_LINES  = CPL_TX_LINES,
  localparam int TAGS      = TX_TAGS + DESC_TAGS + WALK_TAGS,
  localparam int TX_PAIR_W = $clog2(TX_PAIRS),
  localparam int TX_FREE_W = $clog2(TX_LINES + 1)
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              pf_reset,
  input  logic           [        TAGS-1:0] tag_free_i,
  // Client requests and grants
  input  logic                              client_alloc_valid_i[NUM_CPL_CLIENTS],
  input  tag_alloc_req_t                    client_alloc_i      [NUM_CPL_CLIENTS],
  output logic                              alloc_ready_o       [NUM_CPL_CLIENTS],
  output logic                              alloc_grant_o       [NUM_CPL_CLIENTS],
  output logic           [       TAG_W-1:0] alloc_tag_o         [NUM_CPL_CLIENTS],
  // Release of a TX read by its client
  input  logic                              tx_release_i,
  input  logic           [       TAG_W-1:0] tx_release_tag_i,
  input  logic           [READ_LINES_W-1:0] tx_release_lines_i,
  // TX tags that still hold line pairs, which must not retire
  output logic           [     TX_TAGS-1:0] tx_pairs_held_o,
  // Pair of a TX line, for the write and read paths
  input  logic           [       TAG_W-1:0] lookup_tag_i        [              2],
  input  logic           [  CPL_SLOT_W-1:0] lookup_slot_i       [              2],
  output logic           [   TX_PAIR_W-1:0] lookup_pair_o       [              2],
  // Every pair of a TX tag, for a client read
  input  logic           [       TAG_W-1:0] read_tag_i,
  output logic           [   TX_PAIR_W-1:0] read_pairs_o        [ CPL_PAIR_SLOTS],
  // Free lines of the TX share
  output logic           [   TX_FREE_W-1:0] tx_free_lines_o
);

  localparam int TX_TAG_BASE = 0;
  localparam int DESC_TAG_BASE = TX_TAGS;
  localparam int WALK_TAG_BASE = TX_TAGS + DESC_TAGS;
  localparam int TX_TAG_W = $clog2(TX_TAGS);
  localparam int STAGE_W = $clog2(CPL_PAIR_SLOTS + 1);

  // Index into the pair map. A TX tag is below TX_TAGS wherever the map is
  // read, and the clamp keeps any other value inside the array.
  function automatic logic [TX_TAG_W-1:0] tx_index(logic [TAG_W-1:0] tag);
    return (tag < TAG_W'(TX_TAGS)) ? TX_TAG_W'(tag) : '0;
  endfunction

  function automatic logic [STAGE_W-1:0] pairs_of(logic [READ_LINES_W-1:0] lines);
    return STAGE_W'((lines + 1'b1) >> 1);
  endfunction

  // ===========================================================================
  // First free tag of each client region
  // ===========================================================================
  // Each region also reports whether a tag is left once its first free tag
  // is granted, for the registered ready of the next cycle.

  logic [TAG_W-1:0] first_free [NUM_CPL_CLIENTS];
  logic             second_free[NUM_CPL_CLIENTS];
  logic             any_free   [NUM_CPL_CLIENTS];

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      any_free[c]    = 1'b0;
      second_free[c] = 1'b0;
      first_free[c]  = '0;
    end
    for (int t = TX_TAG_BASE + TX_TAGS - 1; t >= TX_TAG_BASE; t--) begin
      if (tag_free_i[t]) begin
        second_free[CPL_CLIENT_DMA_TX] = any_free[CPL_CLIENT_DMA_TX];
        any_free[CPL_CLIENT_DMA_TX]    = 1'b1;
        first_free[CPL_CLIENT_DMA_TX]  = TAG_W'(t);
      end
    end
    for (int t = DESC_TAG_BASE + DESC_TAGS - 1; t >= DESC_TAG_BASE; t--) begin
      if (tag_free_i[t]) begin
        second_free[CPL_CLIENT_QMGR] = any_free[CPL_CLIENT_QMGR];
        any_free[CPL_CLIENT_QMGR]    = 1'b1;
        first_free[CPL_CLIENT_QMGR]  = TAG_W'(t);
      end
    end
    for (int t = WALK_TAG_BASE + WALK_TAGS - 1; t >= WALK_TAG_BASE; t--) begin
      if (tag_free_i[t]) begin
        second_free[CPL_CLIENT_XLATE] = any_free[CPL_CLIENT_XLATE];
        any_free[CPL_CLIENT_XLATE]    = 1'b1;
        first_free[CPL_CLIENT_XLATE]  = TAG_W'(t);
      end
    end
  end

  // ===========================================================================
  // TX pair free list and stage
  // ===========================================================================
  // A TX read takes up to four pairs at its grant, so the pairs are popped
  // from the free list into a stage of four ahead of the requests, one a
  // cycle, and a grant takes the oldest of them at once.

  logic                          pair_pop;
  logic                          pair_avail;
  logic [         TX_PAIR_W-1:0] pair_head;
  logic                          pair_push;
  logic [         TX_PAIR_W-1:0] pair_push_index;
  logic                          pair_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TX_PAIRS+1)-1:0] pair_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hep_fifo #(
    .WIDTH(TX_PAIR_W),
    .DEPTH(TX_PAIRS)
  ) u_pair_free (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(pair_push),
    .push_ready_o(pair_push_ready),
    .push_data_i (pair_push_index),
    .pop_valid_o (pair_avail),
    .pop_ready_i (pair_pop),
    .pop_data_o  (pair_head),
    .count_o     (pair_count)
  );

  logic [TX_PAIR_W-1:0] stage_q          [CPL_PAIR_SLOTS];
  logic [  STAGE_W-1:0] stage_count_q;
  logic [  STAGE_W-1:0] stage_kept;
  logic [  STAGE_W-1:0] stage_count_next;
  logic [  STAGE_W-1:0] tx_grant_pairs;
  logic                 init_done_q;

  assign tx_grant_pairs   = alloc_grant_o[CPL_CLIENT_DMA_TX]
                          ? pairs_of(client_alloc_i[CPL_CLIENT_DMA_TX].lines) : '0;
  assign stage_kept       = stage_count_q - tx_grant_pairs;
  assign pair_pop         = pair_avail && init_done_q && stage_kept < STAGE_W'(CPL_PAIR_SLOTS);
  assign stage_count_next = stage_kept + STAGE_W'(pair_pop);

  // Pairs left after a grant move to the front, and a popped pair goes behind them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q <= '0;
    end else begin
      stage_count_q <= stage_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < CPL_PAIR_SLOTS; s++) begin
      logic [STAGE_W:0] from;
      from = (STAGE_W + 1)'(s) + (STAGE_W + 1)'(tx_grant_pairs);
      if (pair_pop && STAGE_W'(s) == stage_kept) begin
        stage_q[s] <= pair_head;
      end else if (from < (STAGE_W + 1)'(CPL_PAIR_SLOTS) && tx_grant_pairs != '0) begin
        stage_q[s] <= stage_q[from[CPL_SLOT_W-1:0]];
      end
    end
  end

  // ===========================================================================
  // TX share
  // ===========================================================================
  // A grant takes the read's lines and a client release returns them in the
  // same cycle. A PF reset ends every TX read, so the whole share is free
  // again from the reset, while the pairs of those reads return afterwards.

  logic [TX_FREE_W-1:0] tx_free_q;
  logic [TX_FREE_W-1:0] tx_free_next;
  logic [TX_FREE_W-1:0] tx_taken;
  logic [TX_FREE_W-1:0] tx_returned;

  assign tx_taken     = alloc_grant_o[CPL_CLIENT_DMA_TX]
                      ? TX_FREE_W'(client_alloc_i[CPL_CLIENT_DMA_TX].lines) : '0;
  assign tx_returned  = tx_release_i ? TX_FREE_W'(tx_release_lines_i) : '0;
  assign tx_free_next = tx_free_q - tx_taken + tx_returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_free_q <= TX_FREE_W'(TX_LINES);
    end else if (pf_reset) begin
      tx_free_q <= TX_FREE_W'(TX_LINES);
    end else begin
      tx_free_q <= tx_free_next;
    end
  end

  assign tx_free_lines_o = tx_free_q;

  // ===========================================================================
  // Grants
  // ===========================================================================
  // Every ready is a register, so that no request reaches it in the same
  // cycle. It is computed for the request that waits, and for the largest
  // read when none waits or the waiting one is granted now.

  logic                    ready_q [NUM_CPL_CLIENTS];
  logic [READ_LINES_W-1:0] tx_need;
  logic                    tx_fits;

  assign tx_need = (client_alloc_valid_i[CPL_CLIENT_DMA_TX] && !alloc_grant_o[CPL_CLIENT_DMA_TX])
                 ? client_alloc_i[CPL_CLIENT_DMA_TX].lines : READ_LINES_W'(READ_LINES_MAX);
  assign tx_fits = tx_free_next >= TX_FREE_W'(tx_need) && stage_count_next >= pairs_of(tx_need);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        ready_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        ready_q[c] <= init_done_q && !pf_reset
                    && (alloc_grant_o[c] ? second_free[c] : any_free[c])
                    && (c != int'(CPL_CLIENT_DMA_TX) || tx_fits);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      alloc_ready_o[c] = ready_q[c];
      alloc_grant_o[c] = ready_q[c] && client_alloc_valid_i[c];
      alloc_tag_o[c]   = first_free[c];
    end
  end

  // ===========================================================================
  // Pair map
  // ===========================================================================
  // A grant writes all four staged pairs into the map of its tag, and only
  // those of its lines are ever read.

  logic [CPL_PAIR_SLOTS-1:0][TX_PAIR_W-1:0] tx_pair_map_q[TX_TAGS];
  logic [STAGE_W-1:0]                       tx_pairs_q   [TX_TAGS];

  always_ff @(posedge clk) begin
    if (alloc_grant_o[CPL_CLIENT_DMA_TX]) begin
      for (int s = 0; s < CPL_PAIR_SLOTS; s++) begin
        tx_pair_map_q[tx_index(alloc_tag_o[CPL_CLIENT_DMA_TX])][s] <= stage_q[s];
      end
      tx_pairs_q[tx_index(alloc_tag_o[CPL_CLIENT_DMA_TX])] <= tx_grant_pairs;
    end
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lookup_pair_o[l] = tx_pair_map_q[tx_index(lookup_tag_i[l])][lookup_slot_i[l]];
    end
  end

  always_comb begin
    for (int slot = 0; slot < CPL_PAIR_SLOTS; slot++) begin
      read_pairs_o[slot] = tx_pair_map_q[tx_index(read_tag_i)][slot];
    end
  end

  // ===========================================================================
  // Pair return
  // ===========================================================================
  // The free list is filled with every pair after reset. A TX tag's pairs are
  // marked for return when its client releases it, or by a PF reset, and
  // return one a cycle. The tag stays held, and so cannot retire or be
  // granted again, until its last pair is back.

  logic [  TX_PAIR_W:0] init_index_q;
  logic [ TX_TAGS-1:0] held_q;
  logic [ TX_TAGS-1:0] return_q;
  logic                return_busy_q;
  logic [TX_TAG_W-1:0] return_tag_q;
  logic [ STAGE_W-1:0] return_left_q;
  logic [ STAGE_W-1:0] return_slot_q;
  logic                return_start;
  logic [TX_TAG_W-1:0] return_first;
  logic                return_last;

  always_comb begin
    return_start = 1'b0;
    return_first = '0;
    for (int t = TX_TAGS - 1; t >= 0; t--) begin
      if (return_q[t]) begin
        return_start = !return_busy_q && init_done_q;
        return_first = TX_TAG_W'(t);
      end
    end
  end

  assign return_last     = return_busy_q && pair_push_ready && return_left_q == STAGE_W'(1);
  assign pair_push       = return_busy_q || !init_done_q;
  assign pair_push_index = init_done_q ? tx_pair_map_q[return_tag_q][return_slot_q[CPL_SLOT_W-1:0]]
                                       : init_index_q[TX_PAIR_W-1:0];
  assign tx_pairs_held_o = held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q   <= 1'b0;
      init_index_q  <= '0;
      return_busy_q <= 1'b0;
      return_tag_q  <= '0;
      return_left_q <= '0;
      return_slot_q <= '0;
    end else begin
      if (!init_done_q && pair_push_ready) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == (TX_PAIR_W + 1)'(TX_PAIRS - 1)) begin
          init_done_q <= 1'b1;
        end
      end
      if (return_start) begin
        return_busy_q <= 1'b1;
        return_tag_q  <= return_first;
        return_left_q <= tx_pairs_q[return_first];
        return_slot_q <= '0;
      end else if (return_busy_q && pair_push_ready) begin
        return_busy_q <= !return_last;
        return_left_q <= return_left_q - 1'b1;
        return_slot_q <= return_slot_q + 1'b1;
      end
    end
  end

  // A release or a reset marks only pairs still held and not yet marked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      return_q <= '0;
    end else begin
      for (int t = 0; t < TX_TAGS; t++) begin
        logic granted;
        granted = alloc_grant_o[CPL_CLIENT_DMA_TX]
               && alloc_tag_o[CPL_CLIENT_DMA_TX] == TAG_W'(TX_TAG_BASE + t);
        if (granted) begin
          held_q[t] <= 1'b1;
        end else if (return_last && return_tag_q == TX_TAG_W'(t)) begin
          held_q[t] <= 1'b0;
        end
        if (return_start && return_first == TX_TAG_W'(t)) begin
          return_q[t] <= 1'b0;
        end else if (pf_reset && (granted || (held_q[t] && !(return_busy_q
                                                             && return_tag_q == TX_TAG_W'(t))))) begin
          return_q[t] <= 1'b1;
        end else if (tx_release_i && tx_index(tx_release_tag_i) == TX_TAG_W'(t) && held_q[t]
                     && !(return_busy_q && return_tag_q == TX_TAG_W'(t))) begin
          return_q[t] <= 1'b1;
        end
      end
    end
  end

endmodule
