// =============================================================================
// hep_queue_mgr_retire.sv : retire queue and wake of parked reads
// =============================================================================

module hep_queue_mgr_retire
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       clear_all,
  input  logic    [  READ_SLOTS-1:0] slot_parked,
  input  logic    [      RING_W-1:0] ring_q      [READ_SLOTS],
  input  logic    [RING_INDEX_W-1:0] start_q     [READ_SLOTS],
  input  logic    [RING_INDEX_W-1:0] finish_q    [READ_SLOTS],
  input  logic    [  READ_SLOTS-1:0] failed_q,
  input  logic    [ READ_SLOT_W-1:0] fill_slot_q,
  input  logic                       fill_closing,
  input  logic                       fill_keep,
  input  logic                       wake_valid,
  input  logic    [      RING_W-1:0] wake_ring,
  input  logic    [RING_INDEX_W-1:0] wake_start,
  output logic                       wake_push,
  output logic    [ READ_SLOT_W-1:0] wake_slot,
  output logic                       retire_valid,
  output retire_t                    retire,
  input  logic                       retire_take
);

  logic                       retire_push;
  logic                       retire_push_ready;
  retire_t                    retire_new;

  // A parked slot waits for the retire of the read before it. The retire is
  // registered before the slots compare it.
  logic                       wake_valid_q;
  logic    [      RING_W-1:0] wake_ring_q;
  logic    [RING_INDEX_W-1:0] wake_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
    end else begin
      wake_valid_q <= wake_valid && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (wake_valid) begin
      wake_ring_q  <= wake_ring;
      wake_start_q <= wake_start;
    end
  end

  // The slot that matches is registered in turn, and is woken only if it is
  // still parked then.
  logic [READ_SLOTS-1:0] wake_match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_match_q <= '0;
    end else begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        wake_match_q[s] <= wake_valid_q && slot_parked[s] && ring_q[s] == wake_ring_q
                        && start_q[s] == wake_start_q && !clear_all;
      end
    end
  end

  // One read of a ring starts at a given index, so one slot at most wakes
  logic [READ_SLOTS-1:0] wake_ready;

  assign wake_ready = wake_match_q & slot_parked;
  assign wake_push  = wake_ready != '0;

  always_comb begin
    wake_slot = '0;
    for (int s = 0; s < READ_SLOTS; s++) begin
      wake_slot = wake_slot | (wake_ready[s] ? READ_SLOT_W'(s) : '0);
    end
  end

  assign retire_push = wake_push || (fill_closing && fill_keep);

  always_comb begin
    logic [READ_SLOT_W-1:0] s;
    s                 = wake_push ? wake_slot : fill_slot_q;
    retire_new.slot   = s;
    retire_new.ring   = ring_q[s];
    retire_new.start  = start_q[s];
    retire_new.finish = finish_q[s];
    retire_new.error  = failed_q[s];
  end

  // One entry per read slot, so a push always finds room
  hep_fifo #(
    .WIDTH($bits(retire_t)),
    .DEPTH(READ_SLOTS)
  ) u_retire_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_all),
    .push_valid_i(retire_push),
    .push_ready_o(retire_push_ready),
    .push_data_i (retire_new),
    .pop_valid_o (retire_valid),
    .pop_ready_i (retire_take),
    .pop_data_o  (retire),
    .count_o     ()
  );

endmodule
