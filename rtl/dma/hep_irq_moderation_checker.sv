// =============================================================================
// hep_irq_moderation_checker.sv : moderation windows and deadline scan
// =============================================================================

module hep_irq_moderation_checker
  import hep_pkg::*;
  import hep_irq_pkg::*;
#(
  parameter int ENTRY_COUNT = hep_irq_pkg::ENTRIES,
  parameter int GROUP_SIZE  = 32,
  parameter int GROUP_W     = 5
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [ENTRY_COUNT-1:0] entry_in_reset,
  input logic [ENTRY_COUNT-1:0] armed_q,
  input logic [ENTRY_COUNT-1:0] window_close,
  input logic [ MOD_TIME_W-1:0] deadline_q     [ENTRY_COUNT],
  input logic [ MOD_TIME_W-1:0] now_q,
  input logic                   scan_active_q,
  input logic [    GROUP_W-1:0] scan_group_q,
  input logic                   tick_end,
  input logic                   setting_request,
  input logic                   event_ready
);

  localparam logic [MOD_TIME_W-1:0] AHEAD_MAX = MOD_TIME_W'(2 ** MOD_INTERVAL_W);

  // Every group is compared once per tick
  assert_scan_in_tick :
  assert property (@(posedge clk) disable iff (!rst_n) tick_end |-> !scan_active_q);

  assert_register_first :
  assert property (@(posedge clk) disable iff (!rst_n) setting_request |-> !event_ready);

  // A reset leaves no window open and closes none
  assert_reset_discards :
  assert property (@(posedge clk) disable iff (!rst_n) (armed_q & $past(entry_in_reset)) == '0);

  assert_reset_silent :
  assert property (@(posedge clk) disable iff (!rst_n) (window_close & entry_in_reset) == '0);

  // An open window's deadline lies ahead of the time base, or is now and its
  // group is still to be compared, so no expiry is missed
  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_entry
    logic [MOD_TIME_W-1:0] ahead;

    assign ahead = deadline_q[e] - now_q;

    assert_deadline_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed_q[e] |-> ahead <= AHEAD_MAX
        && (ahead != '0 || (scan_active_q && scan_group_q <= GROUP_W'(e / GROUP_SIZE))));
  end

endmodule

bind hep_irq_moderation hep_irq_moderation_checker #(
  .ENTRY_COUNT(ENTRY_COUNT),
  .GROUP_SIZE (GROUP_SIZE),
  .GROUP_W    (GROUP_W)
) u_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .entry_in_reset (entry_in_reset),
  .armed_q        (armed_q),
  .window_close   (window_close),
  .deadline_q     (deadline_q),
  .now_q          (now_q),
  .scan_active_q  (scan_active_q),
  .scan_group_q   (scan_group_q),
  .tick_end       (tick_end),
  .setting_request(setting_request),
  .event_ready    (event_ready)
);
