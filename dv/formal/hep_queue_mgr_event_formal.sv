// =============================================================================
// hep_queue_mgr_event_formal.sv : formal harness of ring stage events
// =============================================================================

module hep_queue_mgr_event_formal
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter  int PAIRS        = 2,
  parameter  int POOL_CHUNKS  = 8,
  parameter  int SHARED       = 4,
  parameter  int SIZE_LOG_MAX = 5,
  parameter  bit CHECK_FACTS  = 1'b1,
  localparam int RINGS        = 2 * PAIRS
) (
  input logic                       clk,
  input logic                       clear_all,
  input logic    [    NUM_FUNC-1:0] quiesce_req,
  input logic    [    NUM_FUNC-1:0] reset_req,
  input logic    [    NUM_FUNC-1:0] tx_func_hold,
  input logic                       reg_op_valid,
  input reg_op_t                    reg_op,
  input qmap_t                      qmap            [PAIRS],
  input logic    [  WB_TIMER_W-1:0] wb_timer,
  input logic    [IDLE_TIMER_W-1:0] idle_timer,
  input logic                       handout_valid,
  input logic    [      RING_W-1:0] handout_ring,
  input logic    [    XL_CTX_W-1:0] handout_ctx,
  input logic    [      WAIT_W-1:0] handout_entry,
  input logic                       handout_refuse,
  input logic                       retire_valid,
  input retire_t                    retire,
  input logic                       commit_valid,
  input commit_t                    commit,
  input logic                       slot_avail,
  input logic    [ READ_SLOT_W-1:0] slot_id,
  input logic    [  READ_SLOTS-1:0] slot_stale,
  input logic                       record_avail,
  input logic    [ WB_RECORD_W-1:0] record_id,
  input logic                       tx_pop,
  input logic                       irq_room,
  input logic                       fetch_limit,
  input logic                       done_arm_valid,
  input logic    [      RING_W-1:0] done_arm_ring,
  input logic                       done_check_valid,
  input logic    [      RING_W-1:0] done_check_ring,
  input logic                       wb_idle_valid,
  input logic    [      RING_W-1:0] wb_idle_ring,
  input logic                       chunk_free_valid,
  input logic    [     CHUNK_W-1:0] chunk_free_id
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                        commit_take;
  logic                        retire_take;
  logic                        irq_push_valid;
  irq_event_t                  irq_push;

  /* verilator lint_off PINCONNECTEMPTY */
  hep_queue_mgr_ring #(
    .PAIRS      (PAIRS),
    .POOL_CHUNKS(POOL_CHUNKS),
    .SHARED     (SHARED)
  ) dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear_all             (clear_all),
    .quiesce_req           (quiesce_req),
    .reset_req             (reset_req),
    .reset_ack             (),
    .tx_func_hold          (tx_func_hold),
    .reg_op_valid          (reg_op_valid),
    .reg_op                (reg_op),
    .qmap                  (qmap),
    .wb_timer              (wb_timer),
    .idle_timer            (idle_timer),
    .qmap_write_valid      (),
    .qmap_write_pair       (),
    .qmap_write_value      (),
    .wb_timer_write_valid  (),
    .wb_timer_write_value  (),
    .idle_timer_write_valid(),
    .idle_timer_write_value(),
    .handout_valid         (handout_valid),
    .handout_ring          (handout_ring),
    .handout_ctx           (handout_ctx),
    .handout_entry         (handout_entry),
    .handout_refuse        (handout_refuse),
    .handout_take          (),
    .handout_ready         (),
    .retire_valid          (retire_valid),
    .retire                (retire),
    .retire_take           (retire_take),
    .commit_valid          (commit_valid),
    .commit                (commit),
    .commit_take           (commit_take),
    .slot_avail            (slot_avail),
    .slot_id               (slot_id),
    .slot_take             (),
    .slot_take_ring        (),
    .slot_take_func        (),
    .slot_release          (),
    .slot_release_id       (),
    .slot_stale            (slot_stale),
    .slot_park             (),
    .slot_free             (),
    .slot_event_id         (),
    .kill_valid            (),
    .kill_ring             (),
    .halt_valid            (),
    .record_avail          (record_avail),
    .record_id             (record_id),
    .record_take           (),
    .record_release        (),
    .record_release_id     (),
    .tx_pop                (tx_pop),
    .irq_room              (irq_room),
    .fetch_limit           (fetch_limit),
    .done_arm_valid        (done_arm_valid),
    .done_arm_ring         (done_arm_ring),
    .done_check_valid      (done_check_valid),
    .done_check_ring       (done_check_ring),
    .wb_idle_valid         (wb_idle_valid),
    .wb_idle_ring          (wb_idle_ring),
    .ring_head             (),
    .ring_handout          (),
    .ring_size_log         (),
    .ring_expired          (),
    .stage2_valid          (),
    .stage2                (),
    .map_write_valid       (),
    .map_write_addr        (),
    .map_write_chunk       (),
    .done_clear_valid      (),
    .done_clear_chunk      (),
    .done_clear_mask       (),
    .base_write_valid      (),
    .base_write_ring       (),
    .base_write_dw         (),
    .base_write_value      (),
    .chunk_free_valid      (chunk_free_valid),
    .chunk_free_id         (chunk_free_id),
    .irq_push_valid        (irq_push_valid),
    .irq_push              (irq_push),
    .pipe_func_busy        (),
    .done_clear_check      (),
    .commit_in_range       (),
    .borrowed              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hep_queue_mgr_event_props u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_all   (clear_all),
    .commit_taken(commit_valid && commit_take),
    .commit      (commit),
    .retire_taken(retire_valid && retire_take),
    .retire_error(retire.error),
    .event_valid (irq_push_valid),
    .irq_event   (irq_push)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Every ring number names one of the rings of the harness, and rings are at
  // most 2**SIZE_LOG_MAX descriptors long. A PF reset clears the unit as the
  // queue manager does. Commits and retires are free in every cycle.

  always @(posedge clk) begin
    assume (clear_all == reset_req[PF_FUNC]);
    assume (reg_op.pair < QUEUE_W'(PAIRS));
    assume (!(reg_op_valid && reg_op.kind == REG_RING && reg_op.field[1:0] == 2'd1)
            || reg_op.wdata[CTRL_SIZE_LSB+:4] <= 4'(SIZE_LOG_MAX));
    assume (handout_ring < RING_W'(RINGS));
    assume (retire.ring < RING_W'(RINGS));
    assume (commit.ring < RING_W'(RINGS));
    assume (done_arm_ring < RING_W'(RINGS));
    assume (done_check_ring < RING_W'(RINGS));
    assume (wb_idle_ring < RING_W'(RINGS));
  end

  // ===========================================================================
  // Pipeline facts
  // ===========================================================================
  // The properties' record of taken operations matches the select and ring
  // stage registers. These facts are proved with the properties and make them
  // inductive.

  function automatic logic taken_matches(logic valid, op_t op, logic [6:0] taken);
    logic wanted;
    wanted = valid && (op.kind == OP_WBCOMMIT || op.kind == OP_RETIRE);
    return taken[6] == wanted
        && (!wanted || (taken[5] == (op.kind == OP_WBCOMMIT) && taken[4] == op.error
                        && (op.kind != OP_WBCOMMIT || taken[3:0] == op.count)));
  endfunction

  always @(posedge clk) begin
    if (rst_n && CHECK_FACTS) begin
      assert (taken_matches(dut.op_valid_q, dut.op_q, u_props.taken_q[0]));
      assert (taken_matches(dut.op2_valid_q, dut.op2_q, u_props.taken_q[1]));
    end
  end

endmodule
