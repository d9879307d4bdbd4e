// =============================================================================
// hep_queue_mgr_ring_read.sv : ring state read ahead of the stage
// =============================================================================

module hep_queue_mgr_ring_read
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter  int RINGS       = NUM_RINGS,
  localparam int RING_PICK_W = $clog2(RINGS)
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             clear_all,
  input  logic                             op_valid_q,
  input  op_t                              op_q,
  input  ring_view_t                       view_next,
  input  logic       [          RINGS-1:0] enable_q,
  input  logic       [          RINGS-1:0] error_q,
  input  logic       [          RINGS-1:0] irq_enable_q,
  input  logic       [          RINGS-1:0] drain_q,
  input  logic       [          RINGS-1:0] base_low_set_q,
  input  logic       [          RINGS-1:0] base_high_set_q,
  input  logic       [          RINGS-1:0] idle_hold_q,
  input  logic       [       VECTOR_W-1:0] vector_q           [RINGS],
  input  logic       [                3:0] size_log_q         [RINGS],
  input  logic       [   RING_INDEX_W-1:0] tail_q             [RINGS],
  input  logic       [   RING_INDEX_W-1:0] fetch_q            [RINGS],
  input  logic       [   RING_INDEX_W-1:0] ready_q            [RINGS],
  input  logic       [   RING_INDEX_W-1:0] handout_q          [RINGS],
  input  logic       [   RING_INDEX_W-1:0] head_q             [RINGS],
  input  logic       [CHUNKS_PER_RING-1:0] chunk_valid_q      [RINGS],
  input  logic       [   RING_COUNT_W-1:0] chunk_count_q      [RINGS],
  input  logic       [   RING_COUNT_W-1:0] read_count_q       [RINGS],
  input  logic                             chunk_write_valid_q,
  input  logic       [    RING_PICK_W-1:0] chunk_write_ring_q,
  input  logic       [        WSLOT_W-1:0] chunk_write_wslot_q,
  input  logic                             chunk_write_set_q,
  output logic                             op2_valid_q,
  output op_t                              op2_q,
  output ring_view_t                       view_q
);

  logic       [RING_PICK_W-1:0] rd;
  ring_view_t                   view_read;

  // Ring numbers inside the unit stay below RINGS
  assign rd = op_q.ring[RING_PICK_W-1:0];

  always_comb begin
    view_read               = '0;
    view_read.enable        = enable_q[rd];
    view_read.error         = error_q[rd];
    view_read.irq_enable    = irq_enable_q[rd];
    view_read.drain         = drain_q[rd];
    view_read.base_low_set  = base_low_set_q[rd];
    view_read.base_high_set = base_high_set_q[rd];
    view_read.idle_hold     = idle_hold_q[rd];
    view_read.vector        = vector_q[rd];
    view_read.size_log      = size_log_q[rd];
    view_read.tail          = tail_q[rd];
    view_read.fetch         = fetch_q[rd];
    view_read.ready         = ready_q[rd];
    view_read.handout       = handout_q[rd];
    view_read.head          = head_q[rd];
    view_read.chunk_valid   = chunk_valid_q[rd];
    if (chunk_write_valid_q && chunk_write_ring_q == rd) begin
      view_read.chunk_valid[chunk_write_wslot_q] = chunk_write_set_q;
    end
    view_read.chunk_count = chunk_count_q[rd];
    view_read.read_count  = read_count_q[rd];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op2_valid_q <= 1'b0;
    end else begin
      op2_valid_q <= op_valid_q && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    op2_q  <= op_q;
    view_q <= (op2_valid_q && op2_q.ring == op_q.ring) ? view_next : view_read;
  end

endmodule
