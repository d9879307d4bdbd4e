// =============================================================================
// hep_fifo_formal.sv : formal harness of hep_fifo
// =============================================================================

module hep_fifo_formal #(
  parameter  int unsigned WIDTH       = 4,
  parameter  int unsigned DEPTH       = 3,
  parameter  bit          USE_RAM     = 1'b0,
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
  input logic             clk,
  input logic             reset_i,
  input logic             clear_i,
  input logic             push_valid_i,
  input logic [WIDTH-1:0] push_data_i,
  input logic             pop_ready_i,
  input logic             track_i
);

  // Reset in the first cycle, and again whenever reset_i is high
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q && !reset_i;

  logic                   push_ready;
  logic                   pop_valid;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  hep_fifo #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .USE_RAM(USE_RAM)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data),
    .count_o     (count)
  );

  hep_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data),
    .count_o     (count),
    .track_i     (track_i)
  );

  // Reset closes both ports. In simulation the bound checker holds this from
  // the second cycle of reset, because a run that starts in reset sees no
  // reset edge.
  p_reset_closed :
  assert property (@(posedge clk) rst_n || (!push_ready && !pop_valid && count == '0));

endmodule
