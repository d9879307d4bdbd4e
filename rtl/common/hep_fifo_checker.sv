// =============================================================================
// hep_fifo_checker.sv : assertions bound to every hep_fifo
// =============================================================================

`ifndef SYNTHESIS

module hep_fifo_checker #(
  parameter  int unsigned WIDTH       = 32,
  parameter  int unsigned DEPTH       = 4,
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1),
  localparam int unsigned ADDR_WIDTH  = (DEPTH > 1) ? $clog2(DEPTH) : 1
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
  input logic [ ADDR_WIDTH-1:0] write_addr,
  input logic [ ADDR_WIDTH-1:0] read_addr
);

  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // Reset, from the second edge on, because a simulation that starts with
  // rst_n low sees no reset edge and clears the flops only at the first clock
  a_reset_closed :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !push_ready_o && !pop_valid_o && (count_o == '0));

  // Control known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {clear_i, push_valid_i, push_ready_o, pop_valid_o, pop_ready_i, count_o}
  ));

  a_push_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$isunknown(push_data_i));

  // Occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_o <= COUNT_WIDTH'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_o < COUNT_WIDTH'(DEPTH));

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |-> count_o != '0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
    clear_i
  ) || count_o == $past(
    count_o
  ) + COUNT_WIDTH'($past(
    push
  )) - COUNT_WIDTH'($past(
    pop
  )));

  // Ready from a flop: closed in the first cycle after reset, then open
  // exactly when neither full nor cleared
  a_ready_first_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !push_ready_o);

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> push_ready_o == (!clear_i && count_o != COUNT_WIDTH'(DEPTH)));

  // Clear
  a_clear_closed :
  assert property (@(posedge clk) disable iff (!rst_n) clear_i |-> !push_ready_o && !pop_valid_o);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear_i |=> count_o == '0 && !pop_valid_o);

  // Storage pointers never pass the last entry
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, write_addr} < (ADDR_WIDTH + 1)'(DEPTH) && {1'b0, read_addr} < (ADDR_WIDTH + 1)'(DEPTH));

  // Output holds until taken or cleared
  a_pop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid_o && !pop_ready_i |=> clear_i || (pop_valid_o && $stable(
    pop_data_o
  )));

  // No bubble behind a pop while entries remain
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop && (count_o > COUNT_WIDTH'(1)) |=> clear_i || pop_valid_o);

  // Liveness at the bound of the output buffer
  a_pop_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_o != '0 && !clear_i |-> ##[0:2] (pop_valid_o || clear_i));

endmodule

bind hep_fifo hep_fifo_checker #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_fifo_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .clear_i     (clear_i),
  .push_valid_i(push_valid_i),
  .push_ready_o(push_ready_o),
  .push_data_i (push_data_i),
  .pop_valid_o (pop_valid_o),
  .pop_ready_i (pop_ready_i),
  .pop_data_o  (pop_data_o),
  .count_o     (count_o),
  .write_addr  (write_addr),
  .read_addr   (read_addr)
);

`endif
