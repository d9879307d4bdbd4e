// =============================================================================
// hep_dma_tx_queue.sv : TX descriptor queue that closes its gaps
// =============================================================================

module hep_dma_tx_queue
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned DEPTH   = 8,
  localparam int unsigned SLOT_W  = $clog2(DEPTH),
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  input logic    push_valid,
  input intake_t push_entry,

  // One entry leaves from any place, and the entries behind it move up
  input logic              remove_valid,
  input logic [SLOT_W-1:0] remove_slot,

  output intake_t               entries   [DEPTH],
  output logic    [COUNT_W-1:0] count,
  output logic    [  DEPTH-1:0] live,
  output logic                  room,
  output logic                  head_fresh
);

  intake_t               entry_q      [DEPTH];
  logic    [COUNT_W-1:0] count_q;
  logic    [COUNT_W-1:0] count_next;
  logic    [  DEPTH-1:0] live_q;
  logic                  head_fresh_q;
  logic    [COUNT_W-1:0] push_slot;

  assign entries    = entry_q;
  assign count      = count_q;
  assign live       = live_q;
  assign room       = (count_q != COUNT_W'(DEPTH));
  assign head_fresh = head_fresh_q;
  assign push_slot  = count_q - COUNT_W'(remove_valid);
  assign count_next = count_q + COUNT_W'(push_valid) - COUNT_W'(remove_valid);

  // The head is new in the cycle after it moves up or fills an empty queue.
  // Each entry also keeps a flag of its own for e < count, so that the
  // function holds decode no count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      live_q       <= '0;
      head_fresh_q <= 1'b0;
    end else begin
      count_q      <= count_next;
      head_fresh_q <= (remove_valid && remove_slot == '0) || (push_valid && push_slot == '0);
      for (int e = 0; e < DEPTH; e++) begin
        live_q[e] <= (32'(e) < 32'(count_next));
      end
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic shift;

    // The last entry is left behind the count when it moves up
    if (e == 0) begin : g_head
      assign shift = remove_valid && (remove_slot == '0);
    end else if (e + 1 < DEPTH) begin : g_behind
      assign shift = remove_valid && (SLOT_W'(e) >= remove_slot);
    end else begin : g_last
      assign shift = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (push_valid && push_slot == COUNT_W'(e)) begin
        entry_q[e] <= push_entry;
      end else if (shift) begin
        entry_q[e] <= entry_q[(e+1)%DEPTH];
      end
    end
  end

endmodule
