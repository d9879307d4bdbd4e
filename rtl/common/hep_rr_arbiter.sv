// =============================================================================
// hep_rr_arbiter.sv : round-robin arbiter with a moving pointer
// =============================================================================

module hep_rr_arbiter #(
  parameter  int unsigned COUNT   = 32,
  localparam int unsigned INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic [  COUNT-1:0] request,
  input  logic               advance,
  output logic               grant_valid,
  output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] pointer_q;
  logic [  COUNT-1:0] above;
  logic [  COUNT-1:0] masked;
  logic               masked_any;
  logic [INDEX_W-1:0] masked_index;
  logic [INDEX_W-1:0] plain_index;

  // Requests at or above the pointer win first
  always_comb begin
    for (int i = 0; i < COUNT; i++) begin
      above[i] = (INDEX_W'(i) >= pointer_q);
    end
  end

  assign masked     = request & above;
  assign masked_any = |masked;

  always_comb begin
    masked_index = '0;
    plain_index  = '0;
    for (int i = COUNT - 1; i >= 0; i--) begin
      if (masked[i]) masked_index = INDEX_W'(i);
      if (request[i]) plain_index = INDEX_W'(i);
    end
  end

  assign grant_valid = |request;
  assign grant_index = masked_any ? masked_index : plain_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance && grant_valid) begin
      pointer_q <= (grant_index == INDEX_W'(COUNT - 1)) ? '0 : grant_index + 1'b1;
    end
  end

endmodule
