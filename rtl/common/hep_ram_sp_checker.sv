// =============================================================================
// hep_ram_sp_checker.sv
// Assertions bound to every hep_ram_sp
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

  // The wrapper has no reset, so these hold from the first clock edge on
  a_req_known :
  assert property (@(posedge clk) !$isunknown(req_i));

  a_control_known :
  assert property (@(posedge clk) req_i |-> !$isunknown({write_i, addr_i}));

  a_addr_range :
  assert property (@(posedge clk) req_i |-> 32'(addr_i) < DEPTH);

  a_write_data_known :
  assert property (@(posedge clk) req_i && write_i |-> !$isunknown(write_data_i));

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
