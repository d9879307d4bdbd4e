// =============================================================================
// hep_dma_tx_arbiter.sv : round-robin arbiter on prefix OR trees
// =============================================================================

module hep_dma_tx_arbiter #(
  parameter  int unsigned COUNT   = 64,
  localparam int unsigned INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic [  COUNT-1:0] request,
  input  logic               advance,
  output logic               grant_valid,
  output logic [  COUNT-1:0] grant_onehot,
  output logic [INDEX_W-1:0] grant_index
);

  // Bit i is set when any bit below i is set. The doubling spans give a tree
  // of log2(COUNT) levels where a priority loop would build a chain.
  function automatic logic [COUNT-1:0] any_below(logic [COUNT-1:0] bits);
    logic [COUNT-1:0] seen;
    seen = bits << 1;
    for (int span = 1; span < COUNT; span *= 2) begin
      seen = seen | (seen << span);
    end
    return seen;
  endfunction

  // Requests above the last grant win first. The mask holds the bits above
  // the last grant, which gives the same order as a pointer one past it.
  logic [COUNT-1:0] above_q;
  logic [COUNT-1:0] masked;
  logic [COUNT-1:0] masked_first;
  logic [COUNT-1:0] plain_first;

  assign masked       = request & above_q;
  assign masked_first = masked & ~any_below(masked);
  assign plain_first  = request & ~any_below(request);

  assign grant_valid  = (request != '0);
  assign grant_onehot = (masked != '0) ? masked_first : plain_first;

  // Index by an OR tree of each bit
  always_comb begin
    grant_index = '0;
    for (int b = 0; b < INDEX_W; b++) begin
      for (int i = 0; i < COUNT; i++) begin
        if (((i >> b) & 1) == 1) grant_index[b] = grant_index[b] | grant_onehot[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (advance && grant_valid) begin
      above_q <= any_below(grant_onehot);
    end
  end

endmodule
