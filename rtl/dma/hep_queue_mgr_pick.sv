// =============================================================================
// hep_queue_mgr_pick.sv : round-robin pick with pipelined find-first
// =============================================================================

module hep_queue_mgr_pick #(
  parameter  int unsigned WIDTH   = 256,
  parameter  int unsigned GROUP   = 16,
  parameter  bit          ROTATE  = 1'b1,
  localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic [  WIDTH-1:0] request,
  input  logic               take,
  output logic               pick_valid,
  output logic [INDEX_W-1:0] pick_index
);

  localparam int unsigned GROUPS = WIDTH / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned LOCAL_W = $clog2(GROUP);

  // ===========================================================================
  // Stage 1: per-group find-first, with and without the rotation mask
  // ===========================================================================

  logic [INDEX_W-1:0] pointer_q;
  logic [  WIDTH-1:0] above_mask;
  logic [  WIDTH-1:0] masked;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      above_mask[i] = ROTATE && (INDEX_W'(i) >= pointer_q);
    end
  end

  assign masked = request & above_mask;

  logic [ GROUPS-1:0] group_any_q;
  logic [ GROUPS-1:0] group_masked_any_q;
  logic [LOCAL_W-1:0] group_first_q       [GROUPS];
  logic [LOCAL_W-1:0] group_masked_first_q[GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q        <= '0;
      group_masked_any_q <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        group_first_q[g]        <= '0;
        group_masked_first_q[g] <= '0;
      end
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_q[g]        <= |request[g*GROUP+:GROUP];
        group_masked_any_q[g] <= |masked[g*GROUP+:GROUP];
        group_first_q[g]      <= '0;
        for (int b = GROUP - 1; b >= 0; b--) begin
          if (request[g*GROUP+b]) group_first_q[g] <= LOCAL_W'(b);
        end
        group_masked_first_q[g] <= '0;
        for (int b = GROUP - 1; b >= 0; b--) begin
          if (masked[g*GROUP+b]) group_masked_first_q[g] <= LOCAL_W'(b);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: group choice
  // ===========================================================================

  logic               found;
  logic [INDEX_W-1:0] found_index;

  always_comb begin
    found       = 1'b0;
    found_index = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_q[g]) begin
        found       = 1'b1;
        found_index = {GROUP_W'(g), group_first_q[g]};
      end
    end
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_masked_any_q[g]) begin
        found_index = {GROUP_W'(g), group_masked_first_q[g]};
      end
    end
  end

  // The two stages see the request and pointer of earlier cycles, so an index
  // taken in either of the last two cycles is held back.
  logic               taken1_valid_q;
  logic               taken2_valid_q;
  logic [INDEX_W-1:0] taken1_index_q;
  logic [INDEX_W-1:0] taken2_index_q;

  assign pick_valid = found
                    && !(taken1_valid_q && taken1_index_q == found_index)
                    && !(taken2_valid_q && taken2_index_q == found_index);
  assign pick_index = found_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q      <= '0;
      taken1_valid_q <= 1'b0;
      taken2_valid_q <= 1'b0;
      taken1_index_q <= '0;
      taken2_index_q <= '0;
    end else begin
      taken1_valid_q <= take && pick_valid;
      taken2_valid_q <= taken1_valid_q;
      taken2_index_q <= taken1_index_q;
      if (take && pick_valid) begin
        taken1_index_q <= pick_index;
        pointer_q      <= pick_index + 1'b1;
      end
    end
  end

endmodule
