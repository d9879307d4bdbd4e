// =============================================================================
// hep_cpl_tracker_props.sv : tag ownership and done events of one tag
// =============================================================================

module hep_cpl_tracker_props
  import hep_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   pf_reset,
  input logic                   alloc_ready   [NUM_CPL_CLIENTS],
  input logic [      TAG_W-1:0] alloc_tag     [NUM_CPL_CLIENTS],
  input logic                   done_valid    [NUM_CPL_CLIENTS],
  input read_done_t             done          [NUM_CPL_CLIENTS],
  input logic                   finish_now,
  input logic [      TAG_W-1:0] finish_tag,
  input logic                   retire_any,
  input logic [TAG_INDEX_W-1:0] retire_tag,
  input logic [TAG_INDEX_W-1:0] watch_tag_i
);

  // ===========================================================================
  // Life of the watched tag
  // ===========================================================================

  logic [NUM_CPL_CLIENTS-1:0] grant;
  logic [NUM_CPL_CLIENTS-1:0] done_event;
  logic                       retire;
  logic                       finish;

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      grant[c]      = alloc_ready[c] && alloc_tag[c] == TAG_W'(watch_tag_i);
      done_event[c] = done_valid[c] && done[c].tag == TAG_W'(watch_tag_i);
    end
  end

  assign retire = retire_any && retire_tag == watch_tag_i;
  assign finish = finish_now && finish_tag == TAG_W'(watch_tag_i);

  logic                       held_q;
  logic                       finished_q;
  logic                       done_q;
  logic [NUM_CPL_CLIENTS-1:0] owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      finished_q <= 1'b0;
      done_q     <= 1'b0;
      owner_q    <= '0;
    end else if (pf_reset) begin
      held_q     <= 1'b0;
      finished_q <= 1'b0;
      done_q     <= 1'b0;
      owner_q    <= '0;
    end else if (grant != '0) begin
      held_q     <= 1'b1;
      finished_q <= 1'b0;
      done_q     <= 1'b0;
      owner_q    <= grant;
    end else begin
      if (retire) held_q <= 1'b0;
      if (finish) finished_q <= 1'b1;
      if (done_event != '0) done_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Exclusive ownership
  p_grant_free :
  assert property (@(posedge clk) !rst_n || grant == '0 || !held_q);

  p_grant_single :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);

  // One done event per allocation, to its owner
  p_done_once :
  assert property (@(posedge clk) !rst_n || done_event == '0
    || (held_q && !done_q && done_event == owner_q));

  // Retirement after the last completion or the timeout
  p_retire_after_end :
  assert property (@(posedge clk) !rst_n || !retire || (held_q && finished_q));

endmodule
