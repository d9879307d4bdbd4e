// =============================================================================
// hep_ram_sp_checker.sv : assertions bound to every hep_ram_sp
// =============================================================================

`ifndef SYNTHESIS

module hep_ram_sp_checker #(
  parameter  int unsigned DEPTH      = 256,
  parameter  int unsigned WIDTH      = 32,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic                  clk,
  input logic                  req_i,
  input logic                  write_i,
  input logic [ADDR_WIDTH-1:0] addr_i,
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

  a_req_known :
  assert property (@(posedge clk) disable iff (!first_edge_done) !$isunknown(req_i));

  a_control_known :
  assert property (@(posedge clk) disable iff (!first_edge_done) req_i |-> !$isunknown({write_i, addr_i}));

  a_addr_range :
  assert property (@(posedge clk) disable iff (!first_edge_done) req_i |-> 32'(addr_i) < DEPTH);

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!first_edge_done) req_i && write_i |-> !$isunknown(write_data_i));

endmodule

bind hep_ram_sp hep_ram_sp_checker #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_ram_checker (
  .clk         (clk),
  .req_i       (req_i),
  .write_i     (write_i),
  .addr_i      (addr_i),
  .write_data_i(write_data_i)
);

`endif
