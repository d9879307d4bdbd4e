// =============================================================================
// hep_queue_mgr_func_limit_checker.sv : descriptor reads started per function
// =============================================================================

module hep_queue_mgr_func_limit_checker
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  clear_all,
  input logic [READ_SLOTS-1:0] slot_started,
  input logic [    FUNC_W-1:0] slot_func   [READ_SLOTS],
  input logic [ 2**FUNC_W-1:0] func_fast
);

  localparam int COUNT_W = $clog2(READ_SLOTS + 1);

  // A read that passed the ring stage reaches the slot table five cycles
  // later, so a function that has been low for eight cycles has no read in
  // between that was allowed under the full limit.
  localparam int SETTLE = 8;

  logic [COUNT_W-1:0] started  [NUM_FUNC];
  logic [COUNT_W-1:0] started_q[NUM_FUNC];
  logic [        3:0] low_run_q[NUM_FUNC];

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      started[f] = '0;
      for (int s = 0; s < READ_SLOTS; s++) begin
        started[f] = started[f] + COUNT_W'(slot_started[s] && slot_func[s] == FUNC_W'(f));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        started_q[f] <= '0;
        low_run_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        started_q[f] <= started[f];
        if (func_fast[f]) low_run_q[f] <= '0;
        else if (low_run_q[f] != '1) low_run_q[f] <= low_run_q[f] + 1'b1;
      end
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func
    // A function held low does not rise past the low limit
    a_reads_low_limit :
    assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      low_run_q[f] >= 4'(SETTLE) && !func_fast[f] && started_q[f] <= COUNT_W'(FUNC_READS_SLOW)
      |-> started[f] <= COUNT_W'(FUNC_READS_SLOW));
  end

endmodule

bind hep_queue_mgr_fetch hep_queue_mgr_func_limit_checker u_func_limit_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .clear_all   (clear_all),
  .slot_started(slot_started),
  .slot_func   (func_q),
  .func_fast   (func_fast)
);
