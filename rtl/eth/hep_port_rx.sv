// =============================================================================
// hep_port_rx.sv : MAC RX framing and packet buffer writes
// =============================================================================

module hep_port_rx
  import hep_pkg::*;
  import hep_port_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic          [       DATA_W-1:0] mac_rx_tdata,
  input  logic          [   BEAT_BYTES-1:0] mac_rx_tkeep,
  input  logic                              mac_rx_tvalid,
  input  logic                              mac_rx_tlast,
  input  logic          [MAC_RX_USER_W-1:0] mac_rx_tuser,
  input  logic                              record_ready,
  output logic                              rx_record_valid,
  output frame_record_t                     rx_record,
  input  logic                              free_valid,
  input  logic          [  PKT_BLOCK_W-1:0] free_block,
  output logic                              rx_free_pop,
  output logic                              rx_link_valid,
  output logic          [  PKT_BLOCK_W-1:0] rx_link_block,
  output logic          [  PKT_BLOCK_W-1:0] rx_link_next,
  output logic                              rx_link_first,
  output logic                              rx_ram_write,
  output logic          [PKT_BLOCK_W+2-1:0] rx_ram_address,
  output logic          [       DATA_W-1:0] rx_ram_data,
  output logic                              port_parser_beat_valid,
  output axis_beat_t                        port_parser_beat,
  output logic                              port_parser_sof,
  output logic                              rx_orphan_event,
  output logic                              rx_refused_event
);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                  valid_s0;
  logic [    DATA_W-1:0] data_s0;
  logic [BEAT_BYTES-1:0] keep_s0;
  logic                  last_s0;
  logic                  sof_s0;
  logic                  error_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= mac_rx_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_rx_tvalid) begin
      data_s0  <= mac_rx_tdata;
      keep_s0  <= mac_rx_tkeep;
      last_s0  <= mac_rx_tlast;
      sof_s0   <= mac_rx_tuser[MAC_RX_USER_SOF];
      error_s0 <= mac_rx_tuser[MAC_RX_USER_ERR];
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic                      active_q;
  logic                      discard_q;
  logic [  BEAT_COUNT_W-1:0] beat_count_q;
  logic [   PKT_BLOCK_W-1:0] current_block_q;
  logic [   PKT_BLOCK_W-1:0] first_block_q;
  logic [FRAME_BLOCKS_W-1:0] blocks_q;
  logic                      overflow_q;
  logic                      oversize_q;

  logic                      start;
  logic                      accept;
  logic                      orphan;
  logic                      refuse;
  logic                      take;
  logic [  BEAT_COUNT_W-1:0] index;
  logic                      truncated;
  logic                      too_long;
  logic                      block_start;
  logic                      allocate;
  logic                      write;
  logic [   PKT_BLOCK_W-1:0] write_block;
  logic [FRAME_BLOCKS_W-1:0] blocks;
  logic [   PKT_BLOCK_W-1:0] first_block;
  logic                      overflow;
  logic                      oversize;
  logic [               6:0] tail_bytes;

  // A start of frame inside a frame is taken as a continuation
  assign start       = valid_s0 && sof_s0 && !active_q;
  assign accept      = start && record_ready;
  assign refuse      = start && !record_ready;
  assign orphan      = valid_s0 && !sof_s0 && !active_q && !discard_q;
  assign take        = accept || (valid_s0 && active_q);

  assign index       = accept ? '0 : beat_count_q;
  assign truncated   = !accept && overflow_q;
  assign too_long    = (index >= BEAT_COUNT_W'(MAX_FRAME_BEATS)) || (!accept && oversize_q);
  assign block_start = (index[1:0] == 2'd0);
  assign allocate    = take && block_start && !truncated && !too_long && free_valid;
  assign write       = take && !truncated && !too_long && (allocate || !block_start);
  assign write_block = allocate ? free_block : current_block_q;
  assign overflow    = truncated || (take && block_start && !too_long && !free_valid);
  assign oversize    = too_long;
  assign blocks      = (accept ? '0 : blocks_q) + FRAME_BLOCKS_W'(allocate);
  assign first_block = accept ? free_block : first_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      discard_q <= 1'b0;
    end else if (valid_s0) begin
      if (take) begin
        active_q <= !last_s0;
      end
      if (orphan || refuse) begin
        discard_q <= !last_s0;
      end else if (accept || last_s0) begin
        discard_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q    <= '0;
      current_block_q <= '0;
      first_block_q   <= '0;
      blocks_q        <= '0;
      overflow_q      <= 1'b0;
      oversize_q      <= 1'b0;
    end else if (take) begin
      beat_count_q    <= (index == '1) ? index : index + 1'b1;
      current_block_q <= write_block;
      first_block_q   <= first_block;
      blocks_q        <= blocks;
      overflow_q      <= overflow;
      oversize_q      <= oversize;
    end
  end

  // ===========================================================================
  // Blocks and buffer write
  // ===========================================================================

  assign rx_free_pop    = allocate;
  assign rx_link_valid  = allocate;
  assign rx_link_first  = accept;
  assign rx_link_block  = current_block_q;
  assign rx_link_next   = free_block;
  assign rx_ram_write   = write;
  assign rx_ram_address = {write_block, index[1:0]};
  assign rx_ram_data    = data_s0;

  // ===========================================================================
  // Frame record
  // ===========================================================================

  always_comb begin
    tail_bytes = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      tail_bytes = tail_bytes + 7'(keep_s0[i]);
    end
  end

  assign rx_record_valid       = take && last_s0;
  assign rx_record.first_block = first_block;
  assign rx_record.length      = {index[FRAME_LEN_W-7:0], 6'b0} + FRAME_LEN_W'(tail_bytes);
  assign rx_record.blocks      = blocks;
  assign rx_record.mac_error   = error_s0 || oversize;
  assign rx_record.overflow    = overflow;

  assign rx_orphan_event       = orphan;
  assign rx_refused_event      = refuse;

  // ===========================================================================
  // Parser feed
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_parser_beat_valid <= 1'b0;
    end else begin
      port_parser_beat_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      port_parser_beat.data <= data_s0;
      port_parser_beat.keep <= keep_s0;
      port_parser_beat.last <= last_s0;
      port_parser_beat.user <= error_s0;
      port_parser_sof       <= accept;
    end
  end

endmodule
