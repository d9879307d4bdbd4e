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
  input logic               pick_valid,
  input logic [INDEX_W-1:0] pick_index,
  input logic               message_accept,
  input logic [INDEX_W-1:0] message_index,
  input logic [INDEX_W-1:0] watch_entry_i
);

  localparam int TRACKED = WATCH_ALL ? ENTRIES : 1;

  // ===========================================================================
  // Watched entries
  // ===========================================================================
  // An entry owes a message from an event that moderation takes for it until
  // the message engine picks it. A pick arms the entry until egress accepts
  // the message request.

  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    logic [INDEX_W-1:0] id;
    logic               pick;
    logic               owed_q;
    logic               armed_q;

    assign id   = WATCH_ALL ? INDEX_W'(t) : watch_entry_i;
    assign pick = pick_valid && pick_index == id;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q  <= 1'b0;
        armed_q <= 1'b0;
      end else begin
        owed_q <= (event_taken && event_index == id) || (owed_q && !pick);
        if (pick) armed_q <= 1'b1;
        else if (message_accept && message_index == id) armed_q <= 1'b0;
      end
    end

    p_pick_owed :
    assert property (@(posedge clk) !rst_n || !pick || owed_q);

    p_message_picked :
    assert property (@(posedge clk) !rst_n || !message_accept || message_index != id || armed_q);
  end

endmodule
