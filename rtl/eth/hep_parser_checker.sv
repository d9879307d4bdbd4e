// =============================================================================
// hep_parser_checker.sv : assertions bound to hep_parser
// =============================================================================

`ifndef SYNTHESIS

module hep_parser_checker
  import hep_pkg::*;
#(
  parameter int PORT_INDEX    = 0,
  parameter int PARSE_LATENCY = 4
) (
  input logic     clk,
  input logic     rst_n,
  input logic     port_parser_beat_valid,
  input logic     port_parser_beat_last,
  input logic     port_parser_sof,
  input logic     parser_cls_key_valid,
  input key_rec_t parser_cls_key
);

  localparam int WINDOW_BEATS = PARSE_WINDOW_BYTES / BEAT_BYTES;

  // ===========================================================================
  // Window close, tracked apart from the design
  // ===========================================================================

  logic       in_frame_q;
  logic [1:0] beats_q;
  logic       take;
  logic [1:0] index;
  logic       close;

  assign take = port_parser_beat_valid && (port_parser_sof || in_frame_q);
  assign index = port_parser_sof ? 2'd0 : beats_q;
  assign close = take && (index < 2'(WINDOW_BEATS)) &&
      ((index == 2'(WINDOW_BEATS - 1)) || port_parser_beat_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      beats_q    <= '0;
    end else if (take) begin
      in_frame_q <= !port_parser_beat_last;
      beats_q    <= (index == 2'(WINDOW_BEATS)) ? index : index + 2'd1;
    end
  end

  logic [FRAME_SEQ_W-1:0] next_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
    end else if (parser_cls_key_valid) begin
      next_seq_q <= parser_cls_key.seq + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {port_parser_beat_valid, parser_cls_key_valid}
  ));

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) port_parser_beat_valid |-> !$isunknown(
    {port_parser_sof, port_parser_beat_last}
  ));

  a_key_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    close |-> ##PARSE_LATENCY parser_cls_key_valid);

  a_key_only_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) parser_cls_key_valid |-> $past(
    close, PARSE_LATENCY
  ));

  a_key_fields :
  assert property (@(posedge clk) disable iff (!rst_n) parser_cls_key_valid |-> !$isunknown(
    parser_cls_key
  ) && (parser_cls_key.port == 1'(PORT_INDEX)) && (parser_cls_key.key.func == '0) &&
    (parser_cls_key.status <= PARSE_NON_IP));

  a_key_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    parser_cls_key_valid |-> parser_cls_key.seq == next_seq_q);

  a_key_empty_unless_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    parser_cls_key_valid && (parser_cls_key.status != PARSE_OK) |-> parser_cls_key.key == '0);

  a_vlan_untagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    parser_cls_key_valid && !parser_cls_key.vlan_valid |-> parser_cls_key.vlan == '0);

  a_ipv4_address_width :
  assert property (@(posedge clk) disable iff (!rst_n)
    parser_cls_key_valid && (parser_cls_key.status == PARSE_OK) && !parser_cls_key.key.ip_v6 |->
        (parser_cls_key.key.src_addr[127:32] == '0) && (parser_cls_key.key.dst_addr[127:32] == '0));

endmodule

bind hep_parser hep_parser_checker #(
  .PORT_INDEX   (PORT_INDEX),
  .PARSE_LATENCY(PARSE_LATENCY)
) u_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .port_parser_beat_valid(port_parser_beat_valid),
  .port_parser_beat_last (port_parser_beat.last),
  .port_parser_sof       (port_parser_sof),
  .parser_cls_key_valid  (parser_cls_key_valid),
  .parser_cls_key        (parser_cls_key)
);

`endif
