// =============================================================================
// hep_fifo_props.sv : FIFO order, count and handshake properties
// =============================================================================

module hep_fifo_props #(
  parameter  int unsigned WIDTH       = 32,
  parameter  int unsigned DEPTH       = 4,
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   clear_i,
  input logic                   push_valid_i,
  input logic                   push_ready_o,
  input logic [      WIDTH-1:0] push_data_i,
  input logic                   pop_valid_o,
  input logic                   pop_ready_i,
  input logic [      WIDTH-1:0] pop_data_o,
  input logic [COUNT_WIDTH-1:0] count_o,
  input logic                   track_i
);

  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // ===========================================================================
  // Reference occupancy and tracked entry
  // ===========================================================================
  // One entry at a time is followed from push to pop with the number of
  // entries in front of it. The formal harness picks it freely, and the
  // simulation bind takes the first push after the last one left.

  logic [COUNT_WIDTH-1:0] model_count_q;
  logic                   tracking_q;
  logic [      WIDTH-1:0] tracked_data_q;
  logic [COUNT_WIDTH-1:0] ahead_q;
  logic                   tracked_head;

  assign tracked_head = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      tracking_q    <= 1'b0;
      ahead_q       <= '0;
    end else if (clear_i) begin
      model_count_q <= '0;
      tracking_q    <= 1'b0;
      ahead_q       <= '0;
    end else begin
      model_count_q <= model_count_q + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
      if (tracking_q) begin
        if (pop && tracked_head) begin
          tracking_q <= 1'b0;
        end else if (pop) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (push && track_i) begin
        tracking_q <= 1'b1;
        ahead_q    <= model_count_q - COUNT_WIDTH'(pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking_q && push && track_i) begin
      tracked_data_q <= push_data_i;
    end
  end

  // Output hold, pop with entries behind, wait for the output buffer, clear,
  // first cycle after reset
  logic             cleared_q;
  logic             opened_q;
  logic             held_q;
  logic             popped_more_q;
  logic [WIDTH-1:0] held_data_q;
  logic [      1:0] wait_q;
  logic             waiting;

  assign waiting = count_o != '0 && !pop_valid_o && !clear_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q     <= 1'b0;
      opened_q      <= 1'b0;
      held_q        <= 1'b0;
      popped_more_q <= 1'b0;
      wait_q        <= '0;
    end else begin
      cleared_q     <= clear_i;
      opened_q      <= 1'b1;
      held_q        <= pop_valid_o && !pop_ready_i;
      popped_more_q <= pop && (count_o > COUNT_WIDTH'(1));
      wait_q        <= (waiting && wait_q != 2'd3) ? wait_q + 2'd1 : 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q <= pop_data_o;
  end
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Order, loss and duplication
  p_tracked_order :
  assert property (@(posedge clk) !rst_n || !(pop && tracked_head) || pop_data_o == tracked_data_q);

  p_tracked_inside :
  assert property (@(posedge clk) !rst_n || !tracking_q || ahead_q < model_count_q);

  // Occupancy
  p_count_exact :
  assert property (@(posedge clk) !rst_n || count_o == model_count_q);

  p_count_range :
  assert property (@(posedge clk) !rst_n || count_o <= COUNT_WIDTH'(DEPTH));

  // Clear
  p_clear_closed :
  assert property (@(posedge clk) !rst_n || !clear_i || (!push_ready_o && !pop_valid_o));

  p_clear_empties :
  assert property (@(posedge clk) !rst_n || !cleared_q || (count_o == '0 && !pop_valid_o));

  // Handshakes. The push ready opens in the second cycle after reset.
  p_push_ready :
  assert property (@(posedge clk)
    !rst_n || push_ready_o == (opened_q && !clear_i && count_o != COUNT_WIDTH'(DEPTH)));

  p_pop_not_empty :
  assert property (@(posedge clk) !rst_n || !pop_valid_o || count_o != '0);

  p_pop_hold :
  assert property (@(posedge clk)
    !rst_n || !held_q || clear_i || (pop_valid_o && pop_data_o == held_data_q));

  p_no_bubble :
  assert property (@(posedge clk) !rst_n || !popped_more_q || clear_i || pop_valid_o);

  p_pop_follows :
  assert property (@(posedge clk)
    !rst_n || count_o == '0 || clear_i || pop_valid_o || wait_q < 2'd2);

endmodule
