// =============================================================================
// hep_irq_order_props.sv : MSI-X messages follow the events of their vector
// =============================================================================

module hep_irq_order_props
  import hep_pkg::*;
  import hep_irq_pkg::*;
#(
  parameter bit WATCH_ALL = 1'b1
) (
  input logic               clk,
  input logic               rst_n,
  input logic               event_taken,
  input logic [INDEX_W-1:0] event_index,
  input logic [ENTRIES-1:0] close_set,
  input logic               pick_valid,
  input logic [INDEX_W-1:0] pick_index,
  input logic               withdraw_valid,
  input logic               message_accept,
  input logic [INDEX_W-1:0] message_index,
  input logic [INDEX_W-1:0] watch_entry_i
);

  localparam int TRACKED = WATCH_ALL ? ENTRIES : 1;

  // ===========================================================================
  // Watched entries
  // ===========================================================================
  // An event that moderation takes for an entry is held until a window of
  // the entry closes. The entry then owes a message until the message engine
  // picks it, and a pick arms the entry until egress accepts the message
  // request. A picked message withdrawn for Bus Master Enable disarms the
  // entry, which owes the message again. An event taken while a message is on
  // its way is held for the next window, so it never counts for a pick
  // already made.

  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    logic [INDEX_W-1:0] id;
    logic               pick;
    logic               close;
    logic               withdraw;
    logic               held_q;
    logic               owed_q;
    logic               armed_q;

    assign id   = WATCH_ALL ? INDEX_W'(t) : watch_entry_i;
    assign pick = pick_valid && pick_index == id;
    assign close = close_set[id];
    assign withdraw = withdraw_valid && message_index == id;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q  <= 1'b0;
        owed_q  <= 1'b0;
        armed_q <= 1'b0;
      end else begin
        held_q <= (event_taken && event_index == id) || (held_q && !close);
        owed_q <= close || withdraw || (owed_q && !pick);
        if (pick) armed_q <= 1'b1;
        else if ((message_accept || withdraw_valid) && message_index == id) armed_q <= 1'b0;
      end
    end

    p_close_held :
    assert property (@(posedge clk) !rst_n || !close || held_q);

    p_pick_owed :
    assert property (@(posedge clk) !rst_n || !pick || owed_q);

    p_message_picked :
    assert property (@(posedge clk) !rst_n || !message_accept || message_index != id || armed_q);

    p_withdraw_picked :
    assert property (@(posedge clk) !rst_n || !withdraw || armed_q);
  end

endmodule
