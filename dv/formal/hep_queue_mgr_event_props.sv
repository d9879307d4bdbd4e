// =============================================================================
// hep_queue_mgr_event_props.sv : ring stage events follow taken commits
// =============================================================================

module hep_queue_mgr_event_props
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic       clear_all,
  input logic       commit_taken,
  input commit_t    commit,
  input logic       retire_taken,
  input logic       retire_error,
  input logic       event_valid,
  input irq_event_t irq_event
);

  // ===========================================================================
  // Operations on their way to the ring stage
  // ===========================================================================
  // The select takes a commit or a retire in one cycle, and the ring stage
  // decides on it two cycles later. A PF reset flushes both steps.

  typedef struct packed {
    logic       valid;
    logic       writeback;
    logic       error;
    logic [3:0] count;
  } taken_t;

  taken_t taken_next;
  taken_t taken_q   [2];

  always_comb begin
    taken_next = '0;
    if (!clear_all && commit_taken) begin
      taken_next = '{valid: 1'b1, writeback: 1'b1, error: commit.error, count: commit.count};
    end else if (!clear_all && retire_taken) begin
      taken_next = '{valid: 1'b1, writeback: 1'b0, error: retire_error, count: '0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q[0] <= '0;
      taken_q[1] <= '0;
    end else begin
      taken_q[0] <= taken_next;
      taken_q[1] <= clear_all ? '0 : taken_q[0];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  p_event_taken :
  assert property (@(posedge clk) !rst_n || !event_valid || taken_q[1].valid);

  p_event_writeback :
  assert property (@(posedge clk) !rst_n || !event_valid || !taken_q[1].writeback
    || taken_q[1].error || irq_event.frames == IRQ_FRAMES_W'(taken_q[1].count));

  p_event_error :
  assert property (@(posedge clk) !rst_n || !event_valid || !taken_q[1].error
    || irq_event.frames == IRQ_FRAMES_W'(1));

  p_event_kind :
  assert property (@(posedge clk) !rst_n || !event_valid || taken_q[1].writeback
    || taken_q[1].error);

endmodule
