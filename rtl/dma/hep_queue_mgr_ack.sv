// =============================================================================
// hep_queue_mgr_ack.sv : quiesce and reset acknowledges of each function
// =============================================================================

module hep_queue_mgr_ack
  import hep_pkg::*;
#(
  parameter int ACK_DELAY = 4
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic [NUM_FUNC-1:0] quiesce_req,
  input  logic [NUM_FUNC-1:0] reset_req,
  input  logic [NUM_FUNC-1:0] quiesce_q,
  input  logic [NUM_FUNC-1:0] reset_done,
  input  logic [NUM_FUNC-1:0] func_busy,
  input  logic                all_busy,
  output logic [NUM_FUNC-1:0] quiesce_settled,
  output logic [NUM_FUNC-1:0] quiesce_ack,
  output logic [NUM_FUNC-1:0] reset_ack
);

  logic [NUM_FUNC-1:0] activity;
  logic [NUM_FUNC-1:0] quiesce_delay_q[ACK_DELAY];
  logic [NUM_FUNC-1:0] quiesce_ack_q;
  logic [NUM_FUNC-1:0] reset_ack_q;

  assign activity = all_busy ? '1 : func_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < ACK_DELAY; d++) quiesce_delay_q[d] <= '0;
      quiesce_ack_q <= '0;
      reset_ack_q   <= '0;
    end else begin
      quiesce_delay_q[0] <= quiesce_q & quiesce_req;
      for (int d = 1; d < ACK_DELAY; d++) begin
        quiesce_delay_q[d] <= quiesce_delay_q[d-1] & quiesce_req;
      end
      quiesce_ack_q <= quiesce_req & (quiesce_ack_q | (quiesce_delay_q[ACK_DELAY-1] & ~activity));
      reset_ack_q   <= reset_req & (reset_ack_q | reset_done);
    end
  end

  assign quiesce_settled = quiesce_delay_q[ACK_DELAY-1] & quiesce_req;
  assign quiesce_ack     = quiesce_ack_q;
  assign reset_ack       = reset_ack_q;

endmodule
