// =============================================================================
// hep_queue_mgr_ring_ready.sv : ring owners, service state and ready maps
// =============================================================================

module hep_queue_mgr_ring_ready
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter  int PAIRS  = NUM_QUEUE_PAIRS,
  parameter  int SHARED = SHARED_CHUNKS,
  localparam int RINGS  = 2 * PAIRS
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic  [NUM_FUNC-1:0] quiesce_req,
  input logic  [NUM_FUNC-1:0] reset_req,
  input logic  [NUM_FUNC-1:0] tx_func_hold,
  input qmap_t                qmap        [PAIRS],

  // Ring state
  input logic [          RINGS-1:0] enable_q,
  input logic [          RINGS-1:0] error_q,
  input logic [          RINGS-1:0] drain_q,
  input logic [                3:0] size_log_q   [RINGS],
  input logic [   RING_INDEX_W-1:0] tail_q       [RINGS],
  input logic [   RING_INDEX_W-1:0] fetch_q      [RINGS],
  input logic [   RING_INDEX_W-1:0] ready_q      [RINGS],
  input logic [   RING_INDEX_W-1:0] handout_q    [RINGS],
  input logic [CHUNKS_PER_RING-1:0] chunk_valid_q[RINGS],
  input logic [   RING_COUNT_W-1:0] chunk_count_q[RINGS],
  input logic [   RING_COUNT_W-1:0] read_count_q [RINGS],
  input logic [          RINGS-1:0] idle_hold_q,
  input logic [          RINGS-1:0] wb_check_q,
  input logic [          RINGS-1:0] wb_busy_q,
  input logic [        CHUNK_W-1:0] borrowed_q,

  // Owners and maps
  output logic [ RINGS-1:0] blocked,
  output logic [FUNC_W-1:0] owner        [RINGS],
  output logic [ RINGS-1:0] fetch_ready,
  output logic [ RINGS-1:0] push_ready,
  output logic [ RINGS-1:0] handout_ready,
  output logic [ RINGS-1:0] wb_ready
);

  localparam int COUNT_W = RING_COUNT_W;

  // ===========================================================================
  // Owner and service of each ring
  // ===========================================================================
  // Function vectors are padded to the range of a function index.

  logic [    RINGS-1:0] tx_held;
  logic [2**FUNC_W-1:0] quiesce_padded;
  logic [2**FUNC_W-1:0] reset_padded;
  logic [2**FUNC_W-1:0] hold_padded;
  logic [ NUM_FUNC-1:0] tx_func_hold_q;

  // TX hold, registered at the block boundary for timing. TX DMA raises it at
  // 3 of 8 queued descriptors, which leaves room for the extra cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_func_hold_q <= '0;
    end else begin
      tx_func_hold_q <= tx_func_hold;
    end
  end

  assign quiesce_padded = (2 ** FUNC_W)'(quiesce_req);
  assign reset_padded   = (2 ** FUNC_W)'(reset_req);
  assign hold_padded    = (2 ** FUNC_W)'(tx_func_hold_q);

  // A ring's service state is registered, a cycle behind its pair mapping and
  // its function's requests.
  logic [RINGS-1:0] blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '1;
    end else begin
      for (int n = 0; n < RINGS; n++) begin
        blocked_q[n] <= !qmap[n % PAIRS].valid
                     || quiesce_padded[qmap[n % PAIRS].func]
                     || reset_padded[qmap[n % PAIRS].func];
      end
    end
  end

  assign blocked = blocked_q;

  always_comb begin
    for (int n = 0; n < RINGS; n++) begin
      owner[n]   = qmap[n%PAIRS].func;
      tx_held[n] = (n >= PAIRS) && hold_padded[qmap[n%PAIRS].func];
    end
  end

  // ===========================================================================
  // Ready maps
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < RINGS; n++) begin
      logic ring_serving;
      logic chunk_ok;
      ring_serving = enable_q[n] && !error_q[n] && !blocked[n] && !drain_q[n];
      chunk_ok = chunk_valid_q[n][wslot(fetch_q[n])] ?
        (fetch_q[n][2:0] != '0 || size_log_q[n] <= 4'(RING_CAP_LOG)) :
        (chunk_count_q[n] == '0 || (chunk_count_q[n] < COUNT_W'(CHUNKS_PER_RING) &&
                                    !idle_hold_q[n] && borrowed_q < CHUNK_W'(SHARED)));
      fetch_ready[n]   = ring_serving && tail_q[n] != fetch_q[n]
                      && read_count_q[n] < COUNT_W'(READS_PER_RING) && chunk_ok;
      push_ready[n] = (n >= PAIRS) && ring_serving && !tx_held[n] && handout_q[n] != ready_q[n];
      handout_ready[n] = !ring_serving || handout_q[n] == tail_q[n] || handout_q[n] != ready_q[n];
      wb_ready[n] = wb_check_q[n] && !wb_busy_q[n] && !blocked[n];
    end
  end

endmodule
