// =============================================================================
// hep_queue_mgr_slot_funcs.sv : read slots counted and timed by function
// =============================================================================

module hep_queue_mgr_slot_funcs
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear_all,
  input  logic [   NUM_FUNC-1:0] quiesce_req,
  input  logic [ READ_SLOTS-1:0] slot_active,
  input  logic [ READ_SLOTS-1:0] slot_unpin,
  input  logic [     FUNC_W-1:0] slot_func      [READ_SLOTS],
  input  logic                   fetch_rec_valid,
  input  logic [READ_SLOT_W-1:0] fetch_rec_slot,
  input  logic                   alloc_granted,
  input  logic [READ_SLOT_W-1:0] alloc_slot,
  input  logic                   done_push,
  input  logic [READ_SLOT_W-1:0] done_slot,
  input  logic                   fill_busy,
  input  logic [READ_SLOT_W-1:0] fill_slot,
  output logic [ READ_SLOTS-1:0] slot_counted,
  output logic                   read_done_valid,
  output logic [     FUNC_W-1:0] read_done_func,
  output logic [  2**FUNC_W-1:0] func_fast,
  output logic [   NUM_FUNC-1:0] func_busy
);

  localparam int TICK_W = 6;
  localparam int AGE_W = 6;
  localparam int LATE_TICKS = READ_LATE_CYCLES >> TICK_W;

  logic [2**FUNC_W-1:0] quiesce_padded;

  assign quiesce_padded = (2 ** FUNC_W)'(quiesce_req);

  // ===========================================================================
  // Reads counted against their function
  // ===========================================================================
  // A read is counted from its record until its slot holds neither a tag nor
  // a step before the tag. The slot is taken again only after its count has
  // been returned, one slot a cycle.

  logic [ READ_SLOTS-1:0] counted_q;
  logic [ READ_SLOTS-1:0] returning;
  logic                   return_found;
  logic [READ_SLOT_W-1:0] return_pick;
  logic                   read_done_valid_q;
  logic [     FUNC_W-1:0] read_done_func_q;

  assign returning = counted_q & ~slot_active;

  always_comb begin
    return_found = 1'b0;
    return_pick  = '0;
    for (int s = READ_SLOTS - 1; s >= 0; s--) begin
      if (returning[s]) begin
        return_found = 1'b1;
        return_pick  = READ_SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q         <= '0;
      read_done_valid_q <= 1'b0;
      read_done_func_q  <= '0;
    end else if (clear_all) begin
      counted_q         <= '0;
      read_done_valid_q <= 1'b0;
    end else begin
      if (return_found) counted_q[return_pick] <= 1'b0;
      if (fetch_rec_valid) counted_q[fetch_rec_slot] <= 1'b1;
      read_done_valid_q <= return_found;
      if (return_found) read_done_func_q <= slot_func[return_pick];
    end
  end

  assign slot_counted    = counted_q;
  assign read_done_valid = read_done_valid_q;
  assign read_done_func  = read_done_func_q;

  // ===========================================================================
  // Read latency and fast functions
  // ===========================================================================
  // A slot's age counts ticks of 64 cycles from its tag grant. A function is
  // fast after a read of it completes within READ_LATE_CYCLES, and slow after
  // one completes later, after its quiesce and after a PF reset.

  logic [   TICK_W-1:0] tick_q;
  logic [    AGE_W-1:0] age_q  [READ_SLOTS];
  logic [2**FUNC_W-1:0] fast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < READ_SLOTS; s++) age_q[s] <= '0;
    end else begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (alloc_granted && alloc_slot == READ_SLOT_W'(s)) begin
          age_q[s] <= '0;
        end else if (tick_q == '1 && age_q[s] != '1) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
      end
    end
  end

  // The completed read's function and lateness are registered before they
  // update the flags, which adds a cycle after the tag match
  logic              done_valid_q;
  logic [FUNC_W-1:0] done_func_q;
  logic              done_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_func_q  <= '0;
      done_late_q  <= 1'b0;
    end else begin
      done_valid_q <= done_push && !clear_all;
      if (done_push) begin
        done_func_q <= slot_func[done_slot];
        done_late_q <= 32'(age_q[done_slot]) >= LATE_TICKS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q <= '0;
    end else if (clear_all) begin
      fast_q <= '0;
    end else begin
      fast_q <= fast_q & ~quiesce_padded;
      if (done_valid_q && !quiesce_padded[done_func_q]) fast_q[done_func_q] <= !done_late_q;
    end
  end

  assign func_fast = fast_q;

  // ===========================================================================
  // Activity for the quiesce acknowledge
  // ===========================================================================

  always_comb begin
    func_busy = '0;
    for (int s = 0; s < READ_SLOTS; s++) begin
      if (slot_active[s] || slot_unpin[s]) func_busy[slot_func[s]] = 1'b1;
    end
    if (fill_busy) func_busy[slot_func[fill_slot]] = 1'b1;
  end

endmodule
