// =============================================================================
// hep_queue_mgr_pick.sv : round-robin pick with pipelined find-first
// =============================================================================

module hep_queue_mgr_pick #(
  parameter  int unsigned WIDTH   = 256,
  parameter  int unsigned GROUP   = 16,
  parameter  bit          ROTATE  = 1'b1,
  parameter  int unsigned HOLD    = 2,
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
  // taken in any of the last HOLD cycles is held back. A requester whose
  // request follows a take later than that sets a larger HOLD.
  logic [   HOLD-1:0] taken_valid_q;
  logic [INDEX_W-1:0] taken_index_q [HOLD];
  logic               held;

  always_comb begin
    held = 1'b0;
    for (int h = 0; h < HOLD; h++) begin
      if (taken_valid_q[h] && taken_index_q[h] == found_index) held = 1'b1;
    end
  end

  assign pick_valid = found && !held;
  assign pick_index = found_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q     <= '0;
      taken_valid_q <= '0;
      for (int h = 0; h < HOLD; h++) taken_index_q[h] <= '0;
    end else begin
      taken_valid_q[0] <= take && pick_valid;
      taken_index_q[0] <= pick_index;
      for (int h = 1; h < HOLD; h++) begin
        taken_valid_q[h] <= taken_valid_q[h-1];
        taken_index_q[h] <= taken_index_q[h-1];
      end
      if (taken_valid_q[0]) pointer_q <= taken_index_q[0] + 1'b1;
    end
  end

endmodule
