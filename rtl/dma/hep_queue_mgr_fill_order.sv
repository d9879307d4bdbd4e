// =============================================================================
// hep_queue_mgr_fill_order.sv : ring-order permission to take a tag and fill
// =============================================================================

module hep_queue_mgr_fill_order
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear_all,
  input  logic [ READ_SLOTS-1:0] before_fill,
  input  logic [ READ_SLOTS-1:0] before_tag,
  input  logic [     RING_W-1:0] ring_q         [READ_SLOTS],
  input  logic [ READ_SLOTS-1:0] stale_q,
  input  logic                   fetch_rec_valid,
  input  logic [READ_SLOT_W-1:0] fetch_rec_slot,
  input  logic [     RING_W-1:0] fetch_rec_ring,
  output logic [ READ_SLOTS-1:0] fill_allowed_q,
  output logic [ READ_SLOTS-1:0] issue_allowed_q
);

  // Reads of one ring are filled in fetch order, so that their buffers are
  // prefetched in ring order. Each slot records the earlier reads of its ring
  // when its read is set up, and waits until those have left the states
  // before their fill, or were dropped. A quiescing read is dropped once it
  // is marked stale.
  logic [READ_SLOTS-1:0] earlier_q[READ_SLOTS];

  // The permission is registered, a cycle behind the slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_allowed_q <= '0;
    end else begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        fill_allowed_q[s] <= (earlier_q[s] & before_fill) == '0 || stale_q[s];
      end
    end
  end

  // A read takes its tag only after the earlier reads of its ring have theirs.
  // A read that holds its tag waits for the earlier reads of its ring to
  // fill, so tags granted out of ring order could all be held by reads whose
  // earlier reads wait for a tag. The permission of a read being set up is
  // cleared until its own earlier reads are recorded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_allowed_q <= '0;
    end else begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        issue_allowed_q[s] <= ((earlier_q[s] & before_tag) == '0 || stale_q[s])
                           && !(fetch_rec_valid && fetch_rec_slot == READ_SLOT_W'(s));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < READ_SLOTS; s++) earlier_q[s] <= '0;
    end else if (clear_all) begin
      for (int s = 0; s < READ_SLOTS; s++) earlier_q[s] <= '0;
    end else if (fetch_rec_valid) begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (READ_SLOT_W'(s) == fetch_rec_slot) begin
          for (int t = 0; t < READ_SLOTS; t++) begin
            earlier_q[s][t] <= t != s && before_fill[t] && ring_q[t] == fetch_rec_ring;
          end
        end else begin
          earlier_q[s][fetch_rec_slot] <= 1'b0;
        end
      end
    end
  end

endmodule
