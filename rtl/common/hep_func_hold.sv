// =============================================================================
// hep_func_hold.sv : contexts held per function, with quiesce and reset acks
// =============================================================================
// One up/down counter per function. A context is claimed by the entry waiting
// at the engine's intake and returned when it finishes. A function's quiesce
// request is acknowledged once it holds no context and has no entry waiting at
// the intake; a reset request is acknowledged one cycle after it is seen.

module hep_func_hold #(
  parameter int unsigned NUM_FUNC = 65,
  parameter int unsigned FUNC_W   = 7,
  parameter int unsigned COUNT_W  = 4
) (
  input  logic                              clk,
  input  logic                              rst_n,
  // Entry waiting at the intake, and whether it claims a context this cycle
  input  logic                              in_valid,
  input  logic                              in_claim,
  input  logic [              FUNC_W-1:0]   in_func,
  // A context is returned
  input  logic                              out_valid,
  input  logic [              FUNC_W-1:0]   out_func,
  input  logic [            NUM_FUNC-1:0]   quiesce_req,
  input  logic [            NUM_FUNC-1:0]   reset_req,
  output logic [NUM_FUNC-1:0][COUNT_W-1:0]  held_q,
  output logic [            NUM_FUNC-1:0]   quiesce_ack,
  output logic [            NUM_FUNC-1:0]   reset_ack
);

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func
    logic here;
    logic up;
    logic down;

    assign here = (in_func == FUNC_W'(f));
    assign up   = in_claim && here;
    assign down = out_valid && (out_func == FUNC_W'(f));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[f] <= '0;
      end else if (up != down) begin
        held_q[f] <= up ? held_q[f] + 1'b1 : held_q[f] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiesce_ack[f] <= 1'b0;
        reset_ack[f]   <= 1'b0;
      end else begin
        quiesce_ack[f] <= quiesce_req[f] && (held_q[f] == '0) && !up && !(in_valid && here);
        reset_ack[f]   <= reset_req[f];
      end
    end
  end

endmodule
