// =============================================================================
// hep_dma_rx_order_props.sv : RX frame writes accepted before its report
// =============================================================================

module hep_dma_rx_order_props #(
  parameter  int unsigned CONTEXTS  = 2,
  parameter  int unsigned IN_FLIGHT = 8,
  parameter  bit          WATCH_ALL = 1'b1,
  localparam int unsigned CTX_W     = $clog2(CONTEXTS)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             pick_valid,
  input logic [CTX_W-1:0] pick_ctx,
  input logic             request_accept,
  input logic [CTX_W-1:0] request_ctx,
  input logic             data_accept,
  input logic             data_last,
  input logic             finish_valid,
  input logic [CTX_W-1:0] finish_ctx,
  input logic [CTX_W-1:0] watch_ctx_i
);

  localparam int unsigned TRACKED = WATCH_ALL ? CONTEXTS : 1;
  localparam int unsigned COUNT_W = $clog2(IN_FLIGHT + 1);

  // ===========================================================================
  // Write TLPs on the egress port
  // ===========================================================================
  // Egress takes the data beats of accepted requests in the order of the
  // requests, so the oldest open request owns the next beat. Each open
  // request is kept here by its context.

  logic [  COUNT_W-1:0] open_count_q;
  logic [  COUNT_W-1:0] open_count_next;
  logic [CTX_W-1:0]     open_ctx_q     [IN_FLIGHT];
  logic                 tlp_sent;
  logic [CTX_W-1:0]     sent_ctx;

  assign tlp_sent        = data_accept && data_last && open_count_q != '0;
  assign sent_ctx        = open_ctx_q[0];
  assign open_count_next = open_count_q + COUNT_W'(request_accept) - COUNT_W'(tlp_sent);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count_q <= '0;
    end else begin
      open_count_q <= open_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(IN_FLIGHT); i++) begin
      if (tlp_sent && i + 1 < int'(IN_FLIGHT)) begin
        open_ctx_q[i] <= open_ctx_q[i+1];
      end
      if (request_accept && COUNT_W'(i) == open_count_q - COUNT_W'(tlp_sent)) begin
        open_ctx_q[i] <= request_ctx;
      end
    end
  end

  p_data_open :
  assert property (@(posedge clk) !rst_n || !data_accept || open_count_q != '0);

  p_open_room :
  assert property (@(posedge clk) !rst_n || open_count_q <= COUNT_W'(IN_FLIGHT));

  // ===========================================================================
  // Watched contexts
  // ===========================================================================
  // A write of a context is open from its pick by the scheduler until egress
  // accepts the last beat of its data.

  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    logic [  CTX_W-1:0] id;
    logic [COUNT_W-1:0] writes_q;

    assign id = WATCH_ALL ? CTX_W'(t) : watch_ctx_i;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_q <= '0;
      end else begin
        writes_q <= writes_q + COUNT_W'(pick_valid && pick_ctx == id)
                  - COUNT_W'(tlp_sent && sent_ctx == id);
      end
    end

    p_sent_picked :
    assert property (@(posedge clk) !rst_n || !tlp_sent || sent_ctx != id || writes_q != '0);

    p_finish_sent :
    assert property (@(posedge clk) !rst_n || !finish_valid || finish_ctx != id || writes_q == '0);
  end

endmodule
