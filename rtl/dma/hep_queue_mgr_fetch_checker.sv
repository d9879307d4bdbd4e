// =============================================================================
// hep_queue_mgr_fetch_checker.sv : ring order of descriptor fills
// =============================================================================

module hep_queue_mgr_fetch_checker
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   fetch_rec_valid,
  input logic [READ_SLOT_W-1:0] fetch_rec_slot,
  input logic [ READ_SLOTS-1:0] before_fill,
  input logic [     RING_W-1:0] ring_q         [READ_SLOTS],
  input logic                   fill_valid,
  input logic [READ_SLOT_W-1:0] fill_slot_q,
  input logic                   alloc_valid_q,
  input logic                   alloc_in_issue
);

  // Issue order of the reads
  int unsigned issued_count_q;
  int unsigned issue_order_q  [READ_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_count_q <= '0;
      for (int s = 0; s < READ_SLOTS; s++) issue_order_q[s] <= '0;
    end else if (fetch_rec_valid) begin
      issued_count_q                <= issued_count_q + 1;
      issue_order_q[fetch_rec_slot] <= issued_count_q;
    end
  end

  // Older reads of the filling slot's ring that have not yet been filled
  logic [READ_SLOTS-1:0] older_unfilled;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      older_unfilled[s] = READ_SLOT_W'(s) != fill_slot_q && before_fill[s]
                       && ring_q[s] == ring_q[fill_slot_q]
                       && issue_order_q[s] < issue_order_q[fill_slot_q];
    end
  end

  // A write to the descriptor store belongs to the oldest unfilled read of its ring
  assert_fill_in_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> older_unfilled == '0);

  // A loaded tag request keeps its slot in S_ISSUE, which the grant relies on
  assert_alloc_slot_in_issue :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_q |-> alloc_in_issue);

endmodule

bind hep_queue_mgr_fetch hep_queue_mgr_fetch_checker u_fetch_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .fetch_rec_valid(fetch_rec_valid),
  .fetch_rec_slot (fetch_rec.slot),
  .before_fill    (before_fill),
  .ring_q         (ring_q),
  .fill_valid     (fill_valid),
  .fill_slot_q    (fill_slot_q),
  .alloc_valid_q  (alloc_valid_q),
  .alloc_in_issue (state_q[alloc_slot_q] == S_ISSUE)
);
