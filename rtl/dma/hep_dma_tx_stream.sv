// =============================================================================
// hep_dma_tx_stream.sv : TX frame assembly for one port
// =============================================================================

module hep_dma_tx_stream
  import hep_pkg::*;
#(
  parameter  int unsigned CONTEXTS   = DMA_TX_CTX,
  parameter  int unsigned BEAT_DEPTH = 128,
  parameter  int unsigned PREFILL    = 96,
  localparam int unsigned CTX_W      = $clog2(CONTEXTS)
) (
  input logic clk,
  input logic rst_n,

  // Frame whose reads are all done
  input  logic                   start_valid,
  output logic                   start_ready,
  input  logic [      CTX_W-1:0] start_ctx,
  input  logic [TAG_INDEX_W-1:0] start_first_tag,
  input  logic [            6:0] start_tags,
  input  logic                   start_error,
  input  logic [   CPL_LINE_W:0] start_lines_left,
  input  logic [            5:0] start_offset,

  // Length and successor of the read now addressed
  output logic [TAG_INDEX_W-1:0] chain_tag,
  input  logic [TAG_INDEX_W-1:0] chain_next,
  input  logic [            9:0] chain_length,

  // Line slot of the shared read port: a line read, or a tag dropped unread
  output logic       line_request,
  input  logic       line_grant,
  output logic       line_read,
  output logic [2:0] line_index,
  output logic [5:0] line_skip,
  output logic [6:0] line_bytes,
  output logic       line_read_last,
  output logic       line_frame_last,

  // Line data returned for this port
  input logic              data_valid,
  input logic [       5:0] data_skip,
  input logic [       6:0] data_bytes,
  input logic              data_frame_last,
  input logic [DATA_W-1:0] data,

  // Frame finished and its context free
  output logic                end_request,
  output logic [   CTX_W-1:0] end_ctx,
  output logic [CPL_LINE_W:0] end_lines_left,
  input  logic                end_grant,

  // Port
  output logic       port_valid,
  output axis_beat_t port_beat,
  input  logic       port_ready
);

  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned BEAT_ENTRY_W = DATA_W + BEAT_BYTES + 1;

  // Line reads in flight, two packer stages and a flush of the last beat
  localparam int unsigned BEAT_SLACK = 7;

  typedef enum logic [2:0] {
    STREAM_IDLE,
    STREAM_LINES,
    STREAM_DISCARD,
    STREAM_END,
    STREAM_GAP
  } stream_state_e;

  // ===========================================================================
  // Line reads
  // ===========================================================================

  stream_state_e                    state_q;
  logic          [       CTX_W-1:0] ctx_q;
  logic          [ TAG_INDEX_W-1:0] tag_q;
  logic          [             6:0] tags_left_q;
  logic          [             2:0] line_q;
  logic          [    CPL_LINE_W:0] lines_left_q;
  logic          [             5:0] skip_q;
  logic                             room;
  logic                             line_fire;
  logic                             read_last_line;
  logic          [             2:0] read_last_index;
  logic          [             9:0] read_end;
  logic          [             6:0] line_begin;
  logic          [             6:0] line_end;
  logic          [BEAT_COUNT_W-1:0] beat_count;

  assign start_ready = (state_q == STREAM_IDLE);
  assign chain_tag = tag_q;
  assign room = (beat_count <= BEAT_COUNT_W'(BEAT_DEPTH - BEAT_SLACK));

  // The tracker keeps a read's data at its address within the lines, so the
  // first read of a buffer that does not start on a line begins at skip_q in
  // its line 0. Later reads start on an MRRS boundary.
  assign read_end = chain_length + 10'(skip_q);
  assign read_last_index = 3'((read_end - 10'd1) >> 6);
  assign read_last_line = (line_q == read_last_index);
  assign line_begin = (line_q == '0) ? 7'(skip_q) : 7'd0;
  assign line_end = read_last_line ? 7'(read_end - 10'({read_last_index, 6'd0})) : 7'd64;

  assign line_request    = ((state_q == STREAM_LINES) && room) ||
                           ((state_q == STREAM_DISCARD) && (tags_left_q != '0));
  assign line_fire = line_request && line_grant;
  assign line_read = (state_q == STREAM_LINES);
  assign line_index = line_q;
  assign line_skip = line_begin[5:0];
  assign line_bytes = line_end - line_begin;
  assign line_read_last = read_last_line || (state_q == STREAM_DISCARD);
  assign line_frame_last = read_last_line && (tags_left_q == 7'd1);

  assign end_request = (state_q == STREAM_END);
  assign end_ctx = ctx_q;
  assign end_lines_left = lines_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= STREAM_IDLE;
      ctx_q        <= '0;
      tag_q        <= '0;
      tags_left_q  <= '0;
      line_q       <= '0;
      lines_left_q <= '0;
      skip_q       <= '0;
    end else begin
      case (state_q)
        STREAM_IDLE: begin
          if (start_valid) begin
            ctx_q        <= start_ctx;
            tag_q        <= start_first_tag;
            tags_left_q  <= start_tags;
            line_q       <= '0;
            lines_left_q <= start_lines_left;
            skip_q       <= start_offset;
            state_q      <= (start_error || start_tags == '0) ? STREAM_DISCARD : STREAM_LINES;
          end
        end

        STREAM_LINES: begin
          if (line_fire) begin
            if (!read_last_line) begin
              line_q <= line_q + 3'd1;
            end else begin
              line_q      <= '0;
              skip_q      <= '0;
              tag_q       <= chain_next;
              tags_left_q <= tags_left_q - 7'd1;
              if (tags_left_q == 7'd1) state_q <= STREAM_END;
            end
          end
        end

        STREAM_DISCARD: begin
          if (line_fire) begin
            tag_q       <= chain_next;
            tags_left_q <= tags_left_q - 7'd1;
          end else if (tags_left_q == '0) begin
            state_q <= STREAM_END;
          end
        end

        STREAM_END: begin
          if (end_grant) state_q <= STREAM_GAP;
        end

        default: state_q <= STREAM_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Packing lines into frame beats
  // ===========================================================================

  // S3 rotates the line by the bytes already packed, S4 merges it with the
  // packer register. The rotation is the only 64-way byte mux, and S4 takes
  // each byte from one of two places, so neither stage holds more than one
  // wide mux level.
  logic              line_valid_s3;
  logic [       5:0] skip_s3;
  logic [       6:0] end_s3;
  logic [       6:0] bytes_s3;
  logic              frame_last_s3;
  logic [DATA_W-1:0] line_s3;
  logic [       5:0] pack_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_s3 <= 1'b0;
    end else begin
      line_valid_s3 <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      skip_s3       <= data_skip;
      end_s3        <= 7'(data_skip) + data_bytes;
      bytes_s3      <= data_bytes;
      frame_last_s3 <= data_frame_last;
      line_s3       <= data;
    end
  end

  function automatic logic [BEAT_BYTES-1:0] byte_mask(logic [6:0] bytes);
    return (bytes >= 7'd64) ? '1 : BEAT_BYTES'((65'd1 << bytes) - 65'd1);
  endfunction

  // Bytes outside a read's data are cleared, then the line is rotated so that
  // its first data byte lands on the first free byte of the packer
  logic [    DATA_W-1:0] line_masked;
  logic [    DATA_W-1:0] line_rotated;
  logic [BEAT_BYTES-1:0] data_mask;
  logic [           5:0] rotate_bytes;

  assign data_mask    = byte_mask(end_s3) & ~byte_mask(7'(skip_s3));
  assign rotate_bytes = pack_count_q - skip_s3;

  always_comb begin
    line_masked = line_s3;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (!data_mask[b]) line_masked[b*8+:8] = '0;
    end
  end

  assign line_rotated = DATA_W'({line_masked, line_masked} << {rotate_bytes, 3'b000} >> DATA_W);

  // Bytes packed before each line, reset at every frame's end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count_q <= '0;
    end else if (line_valid_s3) begin
      pack_count_q <= frame_last_s3 ? 6'd0 : 6'(7'(pack_count_q) + bytes_s3);
    end
  end

  logic              line_valid_s4;
  logic [       5:0] count_s4;
  logic [       6:0] bytes_s4;
  logic              frame_last_s4;
  logic [DATA_W-1:0] rotated_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_s4 <= 1'b0;
    end else begin
      line_valid_s4 <= line_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid_s3) begin
      count_s4      <= pack_count_q;
      bytes_s4      <= bytes_s3;
      frame_last_s4 <= frame_last_s3;
      rotated_s4    <= line_rotated;
    end
  end

  logic [    DATA_W-1:0] pack_q;
  logic [           5:0] flush_count_q;
  logic                  pack_flush_q;
  logic [BEAT_BYTES-1:0] below_count;
  logic [    DATA_W-1:0] merged;
  logic [    DATA_W-1:0] carried;
  logic [           7:0] total;
  logic                  push;
  logic [    DATA_W-1:0] push_data;
  logic [BEAT_BYTES-1:0] push_keep;
  logic                  push_last;

  // Below the count a byte comes from the packer, above it from the line. The
  // rotated bytes below the count are the ones that spill into the next beat.
  assign below_count = byte_mask(7'(count_s4));
  assign total       = 8'(count_s4) + 8'(bytes_s4);

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      merged[b*8+:8]  = below_count[b] ? pack_q[b*8+:8] : rotated_s4[b*8+:8];
      carried[b*8+:8] = below_count[b] ? rotated_s4[b*8+:8] : 8'd0;
    end
  end

  // A frame's last line may leave a partial beat, flushed in the next cycle
  always_comb begin
    push      = 1'b0;
    push_data = pack_q;
    push_keep = byte_mask(7'(flush_count_q));
    push_last = 1'b1;
    if (line_valid_s4) begin
      push_data = merged;
      if (total >= 8'd64) begin
        push      = 1'b1;
        push_keep = '1;
        push_last = frame_last_s4 && (total == 8'd64);
      end else if (frame_last_s4) begin
        push      = 1'b1;
        push_keep = byte_mask(7'(total));
      end
    end else if (pack_flush_q) begin
      push = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_flush_q  <= 1'b0;
      flush_count_q <= '0;
    end else if (line_valid_s4) begin
      pack_flush_q  <= frame_last_s4 && (total > 8'd64);
      flush_count_q <= 6'(total);
    end else if (pack_flush_q) begin
      pack_flush_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid_s4) begin
      pack_q <= (total >= 8'd64) ? carried : merged;
    end
  end

  // ===========================================================================
  // Beat queue
  // ===========================================================================

  // A frame is offered once it is whole in the queue or PREFILL beats deep.
  // While both ports stream, each gets at least every other line read, so a
  // frame of up to MAX_FRAME_BYTES offered at PREFILL beats cannot run dry
  // even when the port takes a beat every cycle.
  logic             queue_push_ready;
  logic             queue_valid;
  logic             queue_pop;
  axis_beat_t       queue_beat;
  logic             started_q;
  logic       [7:0] whole_q;
  logic             whole_in;
  logic             whole_out;

  hep_fifo #(
    .WIDTH  (BEAT_ENTRY_W),
    .DEPTH  (BEAT_DEPTH),
    .USE_RAM(1'b1)
  ) u_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(push),
    .push_ready_o(queue_push_ready),
    .push_data_i ({push_data, push_keep, push_last}),
    .pop_valid_o (queue_valid),
    .pop_ready_i (queue_pop),
    .pop_data_o  ({queue_beat.data, queue_beat.keep, queue_beat.last}),
    .count_o     (beat_count)
  );

  assign queue_beat.user = 1'b0;
  assign whole_in = push && push_last;
  assign whole_out = queue_pop && queue_beat.last;
  assign port_valid      = queue_valid &&
                           (started_q || whole_q != '0 || beat_count >= BEAT_COUNT_W'(PREFILL));
  assign port_beat = queue_beat;
  assign queue_pop = port_valid && port_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      whole_q   <= '0;
    end else begin
      if (queue_pop) begin
        started_q <= !queue_beat.last;
      end
      if (whole_in != whole_out) begin
        whole_q <= whole_in ? whole_q + 8'd1 : whole_q - 8'd1;
      end
    end
  end

endmodule
