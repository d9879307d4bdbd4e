// =============================================================================
// hep_ram_1r1w_checker.sv : assertions bound to every hep_ram_1r1w
// =============================================================================

`ifndef SYNTHESIS

module hep_ram_1r1w_checker #(
  parameter  int unsigned DEPTH      = 256,
  parameter  int unsigned WIDTH      = 32,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic                  clk,
  input logic                  read_i,
  input logic [ADDR_WIDTH-1:0] read_addr_i,
  input logic                  write_i,
  input logic [ADDR_WIDTH-1:0] write_addr_i,
  input logic [     WIDTH-1:0] write_data_i
);

  // The wrapper has no reset. Its controls come from flops that a simulation
  // starting in reset clears only at the first clock edge, so the checks
  // start after that edge.
  // The disable condition is not sampled, so the flag that enables the checks
  // is set at the second edge, where the attempt sees controls written by the
  // first one.
  logic [1:0] edges_seen;
  logic       first_edge_done;

  initial edges_seen = 2'b00;

  always @(posedge clk) edges_seen <= {edges_seen[0], 1'b1};

  assign first_edge_done = edges_seen[1];

  a_enable_known :
  assert property (@(posedge clk) disable iff (!first_edge_done) !$isunknown({read_i, write_i}));

  a_read_addr :
  assert property (@(posedge clk) disable iff (!first_edge_done) read_i |-> !$isunknown(read_addr_i) && 32'(read_addr_i) < DEPTH);

  a_write_addr :
  assert property (@(posedge clk) disable iff (!first_edge_done) write_i |-> !$isunknown(
    write_addr_i
  ) && 32'(write_addr_i) < DEPTH);

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!first_edge_done) write_i |-> !$isunknown(write_data_i));

endmodule

bind hep_ram_1r1w hep_ram_1r1w_checker #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_ram_checker (
  .clk         (clk),
  .read_i      (read_i),
  .read_addr_i (read_addr_i),
  .write_i     (write_i),
  .write_addr_i(write_addr_i),
  .write_data_i(write_data_i)
);

`endif
