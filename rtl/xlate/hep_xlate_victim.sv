// =============================================================================
// hep_xlate_victim.sv : IOTLB fill way choice
// =============================================================================

module hep_xlate_victim
  import hep_pkg::*;
  import hep_xlate_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                pipe_victim_fill_s2,
  input  logic [ XL_WAYS-1:0] pipe_victim_pinned_s2,
  input  logic [ XL_WAYS-1:0] pipe_victim_live_s2,
  output logic                victim_pipe_write_s2,
  output logic [XL_WAY_W-1:0] victim_pipe_way_s2
);

  // A free or dead unpinned way first, then round robin over unpinned ways
  logic [XL_WAY_W-1:0] victim_rr_q;
  logic                fill_free;
  logic [XL_WAY_W-1:0] fill_free_way;
  logic                fill_rotate;
  logic [XL_WAY_W-1:0] fill_rotate_way;

  always_comb begin
    fill_free       = 1'b0;
    fill_free_way   = '0;
    fill_rotate     = 1'b0;
    fill_rotate_way = '0;
    for (int w = XL_WAYS - 1; w >= 0; w--) begin
      if (!pipe_victim_pinned_s2[w] && !pipe_victim_live_s2[w]) begin
        fill_free     = 1'b1;
        fill_free_way = XL_WAY_W'(w);
      end
    end
    for (int k = XL_WAYS - 1; k >= 0; k--) begin
      if (!pipe_victim_pinned_s2[victim_rr_q+XL_WAY_W'(k)]) begin
        fill_rotate     = 1'b1;
        fill_rotate_way = victim_rr_q + XL_WAY_W'(k);
      end
    end
  end

  assign victim_pipe_way_s2   = fill_free ? fill_free_way : fill_rotate_way;
  assign victim_pipe_write_s2 = pipe_victim_fill_s2 && (fill_free || fill_rotate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_rr_q <= '0;
    end else if (victim_pipe_write_s2) begin
      victim_rr_q <= victim_rr_q + 1'b1;
    end
  end

endmodule
