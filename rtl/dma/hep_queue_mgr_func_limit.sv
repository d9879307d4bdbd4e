// =============================================================================
// hep_queue_mgr_func_limit.sv : descriptor read limit of each function
// =============================================================================

module hep_queue_mgr_func_limit
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                clear_all,
  input logic [NUM_FUNC-1:0] quiesce_req,

  // Slot table
  input logic [ READ_SLOTS-1:0] slot_busy,
  input logic [ READ_SLOTS-1:0] slot_waiting,
  input logic [     FUNC_W-1:0] slot_func   [READ_SLOTS],
  input logic                   take_valid,
  input logic [     FUNC_W-1:0] take_func,
  input logic                   grant_valid,
  input logic [READ_SLOT_W-1:0] grant_slot,
  input logic                   done_valid,
  input logic [READ_SLOT_W-1:0] done_slot,

  // Fetch in the ring read step, whose slot is in the take register
  output logic                 limit_reached_q,
  output logic [2**FUNC_W-1:0] func_fast
);

  localparam int FUNC_SPAN = 2 ** FUNC_W;
  localparam int COUNT_W = $clog2(READ_SLOTS + 2);
  localparam int GROUP = 8;
  localparam int GROUPS = READ_SLOTS / GROUP;
  localparam int GROUP_COUNT_W = $clog2(GROUP + 1);

  logic [ NUM_FUNC-1:0] fast_q;
  logic [FUNC_SPAN-1:0] fast_padded;

  assign fast_padded = FUNC_SPAN'(fast_q);
  assign func_fast   = fast_padded;

  // ===========================================================================
  // Slots held by the fetch's function
  // ===========================================================================
  // Counted from the slot table itself, so that no path of a slot back to
  // free has to return a count. The fetch's own slot is still in the take
  // register, which also gives its function.

  logic [   READ_SLOTS-1:0] slot_match;
  logic [GROUP_COUNT_W-1:0] group_count[GROUPS];
  logic [      COUNT_W-1:0] held;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      slot_match[s] = slot_busy[s] && slot_func[s] == take_func;
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_count[g] = '0;
      for (int b = 0; b < GROUP; b++) begin
        group_count[g] = group_count[g] + GROUP_COUNT_W'(slot_match[g*GROUP+b]);
      end
    end
  end

  always_comb begin
    held = COUNT_W'(take_valid);
    for (int g = 0; g < GROUPS; g++) held = held + COUNT_W'(group_count[g]);
  end

  // Only a function held low is limited. Others have the ring limit alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_reached_q <= 1'b0;
    end else begin
      limit_reached_q <= !fast_padded[take_func] && held > COUNT_W'(FUNC_READS_SLOW);
    end
  end

  // ===========================================================================
  // Read age
  // ===========================================================================
  // A sweep visits one slot a cycle. The age of a read counts the visits
  // from its tag grant while it waits for its done event, and the read is
  // late at the visit after the age is full.

  localparam int AGE_W = $clog2(READ_LATE_CYCLES / READ_SLOTS);

  logic [READ_SLOT_W-1:0] sweep_q;
  logic [      AGE_W-1:0] age_q     [READ_SLOTS];
  logic [ READ_SLOTS-1:0] late_q;
  logic                   late_rise;

  assign late_rise = slot_waiting[sweep_q] && !late_q[sweep_q] && age_q[sweep_q] == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
      late_q  <= '0;
      for (int s = 0; s < READ_SLOTS; s++) age_q[s] <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (grant_valid && grant_slot == READ_SLOT_W'(s)) begin
          age_q[s]  <= '0;
          late_q[s] <= 1'b0;
        end else if (sweep_q == READ_SLOT_W'(s) && slot_waiting[s]) begin
          if (age_q[s] == '1) late_q[s] <= 1'b1;
          else age_q[s] <= age_q[s] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Fast functions
  // ===========================================================================
  // A done event in time lifts its function's limit, and a late read lowers
  // it again. Functions start low after reset, PF reset and quiesce.

  logic              late_event_q;
  logic [FUNC_W-1:0] late_func_q;
  logic              done_event_q;
  logic [FUNC_W-1:0] done_func_q;
  logic              done_fast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_event_q <= 1'b0;
      done_event_q <= 1'b0;
    end else begin
      late_event_q <= late_rise && !clear_all;
      done_event_q <= done_valid && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (late_rise) late_func_q <= slot_func[sweep_q];
    if (done_valid) begin
      done_func_q <= slot_func[done_slot];
      done_fast_q <= !late_q[done_slot] && !(late_rise && sweep_q == done_slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q <= '0;
    end else if (clear_all) begin
      fast_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (quiesce_req[f] || (late_event_q && late_func_q == FUNC_W'(f))) begin
          fast_q[f] <= 1'b0;
        end else if (done_event_q && done_func_q == FUNC_W'(f)) begin
          fast_q[f] <= done_fast_q;
        end
      end
    end
  end

endmodule
