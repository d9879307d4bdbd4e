// =============================================================================
// hep_queue_mgr_func_reads.sv : descriptor reads in flight of each function
// =============================================================================

module hep_queue_mgr_func_reads
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int RINGS = NUM_RINGS
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 clear_all,
  input  logic [2**FUNC_W-1:0] func_fast,
  input  logic [   FUNC_W-1:0] next_func,
  input  logic                 take_valid,
  input  logic [   FUNC_W-1:0] take_func,
  input  logic                 done_valid,
  input  logic [   FUNC_W-1:0] done_func,
  input  logic                 stage_fetch,
  input  logic                 stage_reset,
  input  logic [   RING_W-1:0] stage_ring,
  input  logic [   FUNC_W-1:0] owner      [RINGS],
  output logic                 func_room_q,
  output logic [    RINGS-1:0] fetch_hold
);

  localparam int FUNC_SPAN = 2 ** FUNC_W;
  localparam int COUNT_W = $clog2(READ_SLOTS + 1);

  // The count rises with the stage's decision to fetch and falls when the
  // fetch unit returns the read, a cycle or more after its tag is released.
  logic [COUNT_W-1:0] reads_q   [FUNC_SPAN];
  logic               same_func;

  assign same_func = take_func == done_func;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNC_SPAN; f++) reads_q[f] <= '0;
    end else if (clear_all) begin
      for (int f = 0; f < FUNC_SPAN; f++) reads_q[f] <= '0;
    end else begin
      if (take_valid && !(done_valid && same_func)) reads_q[take_func] <= reads_q[take_func] + 1'b1;
      if (done_valid && !(take_valid && same_func)) reads_q[done_func] <= reads_q[done_func] - 1'b1;
    end
  end

  // Room of the operation that enters the stage next, with the fetch that
  // the stage decides in this cycle already counted
  logic [COUNT_W-1:0] next_reads;
  logic [COUNT_W-1:0] next_cap;
  logic               room_now;
  logic               room_after;

  assign next_reads = reads_q[next_func];
  assign next_cap   = func_fast[next_func] ? COUNT_W'(FUNC_READS_FAST) : COUNT_W'(FUNC_READS_SLOW);
  assign room_now   = next_reads < next_cap;
  assign room_after = next_reads + 1'b1 < next_cap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_room_q <= 1'b0;
    end else begin
      func_room_q <= (take_valid && take_func == next_func) ? room_after : room_now;
    end
  end

  // A ring whose fetch was refused for its function's count is not picked
  // for a fetch again until a read of that function is returned, or until a
  // register write or reset of the ring passes the stage
  logic [ RINGS-1:0] hold_q;
  logic              done_valid_q;
  logic [FUNC_W-1:0] done_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= '0;
      done_valid_q <= 1'b0;
      done_func_q  <= '0;
    end else if (clear_all) begin
      hold_q       <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid;
      done_func_q  <= done_func;
      for (int n = 0; n < RINGS; n++) begin
        if (stage_fetch && stage_ring == RING_W'(n)) begin
          hold_q[n] <= !func_room_q;
        end else if ((stage_reset && stage_ring == RING_W'(n))
                     || (done_valid_q && owner[n] == done_func_q)) begin
          hold_q[n] <= 1'b0;
        end
      end
    end
  end

  assign fetch_hold = hold_q;

endmodule
