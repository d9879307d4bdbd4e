// =============================================================================
// hep_cpl_tracker_alloc.sv : tag grants, TX line pairs and reservation
// =============================================================================

module hep_cpl_tracker_alloc
  import hep_pkg::*;
  import hep_cpl_tracker_pkg::*;
#(
  parameter  int TX_TAGS   = 80,
  parameter  int DESC_TAGS = 32,
  parameter  int WALK_TAGS = 16,
  parameter  int TX_PAIRS  = 208,
  parameter  int TX_LINES  = CPL_TX_LINES,
  localparam int TAGS      = TX_TAGS + DESC_TAGS + WALK_TAGS,
  localparam int TX_PAIR_W = $clog2(TX_PAIRS)
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              pf_reset,
  input  logic           [        TAGS-1:0] tag_free_i,
  // Client requests and grants
  input  logic                              client_alloc_valid_i[NUM_CPL_CLIENTS],
  input  tag_alloc_req_t                    client_alloc_i      [NUM_CPL_CLIENTS],
  output logic                              alloc_grant_o       [NUM_CPL_CLIENTS],
  output logic           [       TAG_W-1:0] alloc_tag_o         [NUM_CPL_CLIENTS],
  output logic                              tx_claim_o,
  output logic           [       TAG_W-1:0] tx_claim_tag_o,
  output logic                              tx_busy_o,
  output logic                              tx_cancel_o,
  output logic           [READ_LINES_W-1:0] tx_cancel_lines_o,
  // Retirement of a tag and the return of its pairs
  input  logic                              retire_tx_i,
  input  logic           [       TAG_W-1:0] retire_tag_i,
  input  logic           [READ_LINES_W-1:0] retire_lines_i,
  input  logic                              retire_committed_i,
  output logic                              pair_release_idle_o,
  // Pair of a TX line, for the write and read paths
  input  logic           [       TAG_W-1:0] lookup_tag_i        [              2],
  input  logic           [  CPL_SLOT_W-1:0] lookup_slot_i       [              2],
  output logic           [   TX_PAIR_W-1:0] lookup_pair_o       [              2],
  // Every pair of a TX tag, for a client read
  input  logic           [       TAG_W-1:0] read_tag_i,
  output logic           [   TX_PAIR_W-1:0] read_pairs_o        [ CPL_PAIR_SLOTS],
  // TX reservation
  input  logic                              reserve_valid_i,
  input  logic           [    CPL_LINE_W:0] reserve_lines_i,
  output logic                              reserve_ready_o,
  input  logic                              unreserve_valid_i,
  input  logic           [    CPL_LINE_W:0] unreserve_lines_i,
  output logic           [  CPL_LINE_W+1:0] tx_committed_o
);

  localparam int TX_TAG_BASE = 0;
  localparam int DESC_TAG_BASE = TX_TAGS;
  localparam int WALK_TAG_BASE = TX_TAGS + DESC_TAGS;
  localparam int TX_TAG_W = $clog2(TX_TAGS);
  localparam int RESERVE_W = CPL_LINE_W + 1;

  // Index into the pair map. A TX tag is below TX_TAGS wherever the map is
  // read, and the clamp keeps any other value inside the array.
  function automatic logic [TX_TAG_W-1:0] tx_index(logic [TAG_W-1:0] tag);
    return (tag < TAG_W'(TX_TAGS)) ? TX_TAG_W'(tag) : '0;
  endfunction

  // ===========================================================================
  // First free tag of each client region
  // ===========================================================================
  // Walk and descriptor tags are granted from the free bitmap at once. A TX
  // tag pops its line pairs from the free list one a cycle before the grant,
  // while the client holds its request.

  logic [TAG_W-1:0] first_free_desc;
  logic [TAG_W-1:0] first_free_walk;
  logic [TAG_W-1:0] first_free_tx;
  logic             any_free_desc;
  logic             any_free_walk;
  logic             any_free_tx;

  always_comb begin
    any_free_desc   = 1'b0;
    any_free_walk   = 1'b0;
    any_free_tx     = 1'b0;
    first_free_desc = '0;
    first_free_walk = '0;
    first_free_tx   = '0;
    for (int t = DESC_TAG_BASE + DESC_TAGS - 1; t >= DESC_TAG_BASE; t--) begin
      if (tag_free_i[t]) begin
        any_free_desc   = 1'b1;
        first_free_desc = TAG_W'(t);
      end
    end
    for (int t = WALK_TAG_BASE + WALK_TAGS - 1; t >= WALK_TAG_BASE; t--) begin
      if (tag_free_i[t]) begin
        any_free_walk   = 1'b1;
        first_free_walk = TAG_W'(t);
      end
    end
    for (int t = TX_TAG_BASE + TX_TAGS - 1; t >= TX_TAG_BASE; t--) begin
      if (tag_free_i[t]) begin
        any_free_tx   = 1'b1;
        first_free_tx = TAG_W'(t);
      end
    end
  end

  // ===========================================================================
  // TX pair free list
  // ===========================================================================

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

  // ===========================================================================
  // TX allocation engine
  // ===========================================================================

  typedef enum logic [1:0] {
    TX_ALLOC_IDLE,
    TX_ALLOC_POP,
    TX_ALLOC_GRANT
  } tx_alloc_state_e;

  tx_alloc_state_e                                     tx_alloc_state_q;
  logic            [         TAG_W-1:0]                tx_alloc_tag_q;
  logic            [               2:0]                tx_alloc_pairs_q;
  logic            [               2:0]                tx_alloc_popped_q;
  logic            [               2:0]                tx_request_pairs;
  logic                                                init_done_q;
  logic            [CPL_PAIR_SLOTS-1:0][TX_PAIR_W-1:0] tx_pair_map_q     [TX_TAGS];

  assign tx_request_pairs = 3'((client_alloc_i[CPL_CLIENT_DMA_TX].lines + 1'b1) >> 1);
  assign tx_claim_o       = tx_alloc_state_q == TX_ALLOC_IDLE && init_done_q && !pf_reset
                          && client_alloc_valid_i[CPL_CLIENT_DMA_TX] && any_free_tx;
  assign tx_claim_tag_o = first_free_tx;
  assign pair_pop = tx_alloc_state_q == TX_ALLOC_POP && pair_avail;

  // A PF reset while a TX tag takes its pairs cancels the grant, because the
  // client may no longer wait for it. The tag is then handed back to retire,
  // which returns its pairs.
  logic tx_alloc_cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_alloc_cancel_q <= 1'b0;
    end else if (tx_alloc_state_q == TX_ALLOC_IDLE) begin
      tx_alloc_cancel_q <= 1'b0;
    end else if (pf_reset) begin
      tx_alloc_cancel_q <= 1'b1;
    end
  end

  assign tx_busy_o         = tx_alloc_state_q != TX_ALLOC_IDLE;
  assign tx_cancel_o       = tx_alloc_state_q == TX_ALLOC_GRANT && (tx_alloc_cancel_q || pf_reset);
  assign tx_cancel_lines_o = READ_LINES_W'({tx_alloc_pairs_q, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_alloc_state_q  <= TX_ALLOC_IDLE;
      tx_alloc_tag_q    <= '0;
      tx_alloc_pairs_q  <= '0;
      tx_alloc_popped_q <= '0;
    end else begin
      case (tx_alloc_state_q)
        TX_ALLOC_IDLE: begin
          if (tx_claim_o) begin
            tx_alloc_state_q  <= TX_ALLOC_POP;
            tx_alloc_tag_q    <= first_free_tx;
            tx_alloc_pairs_q  <= tx_request_pairs;
            tx_alloc_popped_q <= '0;
          end
        end
        TX_ALLOC_POP: begin
          if (pair_pop) begin
            tx_alloc_popped_q <= tx_alloc_popped_q + 1'b1;
            if (tx_alloc_popped_q + 1'b1 == tx_alloc_pairs_q) begin
              tx_alloc_state_q <= TX_ALLOC_GRANT;
            end
          end
        end
        TX_ALLOC_GRANT: begin
          tx_alloc_state_q <= TX_ALLOC_IDLE;
        end
        default: tx_alloc_state_q <= TX_ALLOC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pair_pop) begin
      tx_pair_map_q[tx_index(tx_alloc_tag_q)][CPL_SLOT_W'(tx_alloc_popped_q)] <= pair_head;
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
  // Grants
  // ===========================================================================

  assign alloc_grant_o[CPL_CLIENT_DMA_TX] = tx_alloc_state_q == TX_ALLOC_GRANT
                                          && !tx_alloc_cancel_q && !pf_reset;
  assign alloc_grant_o[CPL_CLIENT_QMGR]   = client_alloc_valid_i[CPL_CLIENT_QMGR] && any_free_desc
                                          && init_done_q && !pf_reset;
  assign alloc_grant_o[CPL_CLIENT_XLATE]  = client_alloc_valid_i[CPL_CLIENT_XLATE] && any_free_walk
                                          && init_done_q && !pf_reset;

  assign alloc_tag_o[CPL_CLIENT_DMA_TX] = tx_alloc_tag_q;
  assign alloc_tag_o[CPL_CLIENT_QMGR] = first_free_desc;
  assign alloc_tag_o[CPL_CLIENT_XLATE] = first_free_walk;

  // ===========================================================================
  // Pair return
  // ===========================================================================
  // The free list is filled with every pair after reset. A retired TX tag
  // then returns its pairs one a cycle.

  logic [   TX_PAIR_W:0] init_index_q;
  logic [     TAG_W-1:0] pair_release_tag_q;
  logic [           2:0] pair_release_left_q;
  logic [CPL_SLOT_W-1:0] pair_release_slot_q;

  assign pair_release_idle_o = pair_release_left_q == '0;
  assign pair_push           = !pair_release_idle_o || !init_done_q;

  always_comb begin
    if (!init_done_q) begin
      pair_push_index = init_index_q[TX_PAIR_W-1:0];
    end else begin
      pair_push_index = tx_pair_map_q[tx_index(pair_release_tag_q)][pair_release_slot_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q         <= 1'b0;
      init_index_q        <= '0;
      pair_release_left_q <= '0;
      pair_release_tag_q  <= '0;
      pair_release_slot_q <= '0;
    end else begin
      if (!init_done_q && pair_push_ready) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == (TX_PAIR_W + 1)'(TX_PAIRS - 1)) begin
          init_done_q <= 1'b1;
        end
      end
      if (retire_tx_i) begin
        pair_release_tag_q  <= retire_tag_i;
        pair_release_left_q <= 3'((retire_lines_i + 1'b1) >> 1);
        pair_release_slot_q <= '0;
      end else if (!pair_release_idle_o && init_done_q && pair_push_ready) begin
        pair_release_left_q <= pair_release_left_q - 1'b1;
        pair_release_slot_q <= pair_release_slot_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // TX reservation
  // ===========================================================================

  // The free count is kept instead of the committed count. The request is
  // compared by halves in parallel, because its ready goes straight back to
  // the client. A PF reset selects last.
  localparam int SPLIT = RESERVE_W / 2;

  logic [RESERVE_W:0] tx_free_q;
  logic [RESERVE_W:0] tx_free_next;
  logic [RESERVE_W:0] tx_release_lines;
  logic [RESERVE_W:0] tx_returned;
  logic [RESERVE_W:0] tx_request;
  logic               tx_high_less;
  logic               tx_high_equal;
  logic               tx_low_fits;
  logic               tx_reserve_fits;
  logic               tx_reserve_take;

  assign tx_release_lines = (retire_tx_i && retire_committed_i) ? (RESERVE_W + 1)'(retire_lines_i)
                                                                : '0;
  assign tx_returned = tx_release_lines
      + (unreserve_valid_i ? (RESERVE_W + 1)'(unreserve_lines_i) : '0);
  assign tx_request = (RESERVE_W + 1)'(reserve_lines_i);
  assign tx_high_less = tx_request[RESERVE_W:SPLIT] < tx_free_q[RESERVE_W:SPLIT];
  assign tx_high_equal = tx_request[RESERVE_W:SPLIT] == tx_free_q[RESERVE_W:SPLIT];
  assign tx_low_fits = tx_request[SPLIT-1:0] <= tx_free_q[SPLIT-1:0];
  assign tx_reserve_fits = tx_high_less || (tx_high_equal && tx_low_fits);
  assign tx_reserve_take = reserve_valid_i && tx_reserve_fits;
  assign reserve_ready_o = tx_reserve_take && !pf_reset;
  assign tx_committed_o = (RESERVE_W + 1)'(TX_LINES) - tx_free_q;
  assign tx_free_next = (tx_reserve_take ? tx_free_q - tx_request : tx_free_q) + tx_returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_free_q <= (RESERVE_W + 1)'(TX_LINES);
    end else begin
      tx_free_q <= pf_reset ? (RESERVE_W + 1)'(TX_LINES) : tx_free_next;
    end
  end

endmodule
