// =============================================================================
// hep_tlp_rx_cpl.sv : completion beat hold until the length check
// =============================================================================

module hep_tlp_rx_cpl
  import hep_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       dec_cpl_valid_s2,
  input  tlp_beat_t                  dec_cpl_beat_s2,
  input  logic      [           6:0] dec_cpl_index_s2,
  input  logic      [           6:0] dec_cpl_last_index_s2,
  input  logic      [DW_INDEX_W-1:0] dec_cpl_last_dw_s2,
  input  cpl_hdr_t                   dec_cpl_hdr_s2,
  output logic                       tlprx_cpl_valid,
  output tlp_beat_t                  tlprx_cpl_beat,
  output cpl_hdr_t                   tlprx_cpl_hdr
);

  // A completion of at most 64 dwords spans five beats. Its beats wait here
  // until its last beat shows whether the Length field holds, because a
  // malformed completion must not reach the tracker. Six entries cover one
  // held completion and the beat that arrives while the previous one drains.
  localparam int HOLD_DEPTH = 6;

  typedef struct packed {
    tlp_beat_t beat;
    logic      group_end;
  } held_beat_t;

  typedef struct packed {
    logic     pass;
    cpl_hdr_t hdr;
  } verdict_t;

  // ===========================================================================
  // Length check per beat
  // ===========================================================================

  logic       beat_push;
  logic       group_end;
  logic       group_pass;
  held_beat_t beat_new;
  verdict_t   verdict_new;

  // Beats past the expected last one belong to a completion already judged
  // malformed, so they are not kept.
  assign beat_push = dec_cpl_valid_s2 && (dec_cpl_index_s2 <= dec_cpl_last_index_s2);
  assign group_end = dec_cpl_beat_s2.eop || (dec_cpl_index_s2 == dec_cpl_last_index_s2);
  assign group_pass = dec_cpl_beat_s2.eop && (dec_cpl_index_s2 == dec_cpl_last_index_s2) &&
                      (dec_cpl_beat_s2.eop_dw == dec_cpl_last_dw_s2);

  assign beat_new.beat = dec_cpl_beat_s2;
  assign beat_new.group_end = group_end;
  assign verdict_new.pass = group_pass;
  assign verdict_new.hdr = dec_cpl_hdr_s2;

  // ===========================================================================
  // Hold queues
  // ===========================================================================

  logic                                  beat_push_ready;
  logic                                  beat_pop_valid;
  logic                                  beat_pop;
  held_beat_t                            beat_head;
  logic       [$clog2(HOLD_DEPTH+1)-1:0] beat_count;
  logic                                  verdict_push_ready;
  logic                                  verdict_pop_valid;
  logic                                  verdict_pop;
  verdict_t                              verdict_head;
  logic       [$clog2(HOLD_DEPTH+1)-1:0] verdict_count;

  hep_fifo #(
    .WIDTH  ($bits(held_beat_t)),
    .DEPTH  (HOLD_DEPTH),
    .USE_RAM(1'b0)
  ) u_beat_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(beat_push),
    .push_ready_o(beat_push_ready),
    .push_data_i (beat_new),
    .pop_valid_o (beat_pop_valid),
    .pop_ready_i (beat_pop),
    .pop_data_o  (beat_head),
    .count_o     (beat_count)
  );

  hep_fifo #(
    .WIDTH  ($bits(verdict_t)),
    .DEPTH  (HOLD_DEPTH),
    .USE_RAM(1'b0)
  ) u_verdict_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(beat_push && group_end),
    .push_ready_o(verdict_push_ready),
    .push_data_i (verdict_new),
    .pop_valid_o (verdict_pop_valid),
    .pop_ready_i (verdict_pop),
    .pop_data_o  (verdict_head),
    .count_o     (verdict_count)
  );

  assign beat_pop    = beat_pop_valid && verdict_pop_valid;
  assign verdict_pop = beat_pop && beat_head.group_end;

  // ===========================================================================
  // Output to the tracker
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlprx_cpl_valid <= 1'b0;
    end else begin
      tlprx_cpl_valid <= beat_pop && verdict_head.pass;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop) begin
      tlprx_cpl_beat <= beat_head.beat;
      tlprx_cpl_hdr  <= verdict_head.hdr;
    end
  end

endmodule
