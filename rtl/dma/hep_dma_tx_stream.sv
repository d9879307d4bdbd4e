// =============================================================================
// hep_dma_tx_stream.sv : TX frame assembly from the completion buffer
// =============================================================================

module hep_dma_tx_stream
  import hep_pkg::*;
#(
  parameter  int unsigned CONTEXTS   = DMA_TX_CTX,
  parameter  int unsigned BEAT_DEPTH = 32,
  parameter  int unsigned PREFILL    = 8,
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
  input  logic                   start_port,
  input  logic                   start_error,
  input  logic [   CPL_LINE_W:0] start_lines_left,

  // Length and successor of the read now addressed
  output logic [TAG_INDEX_W-1:0] chain_tag,
  input  logic [TAG_INDEX_W-1:0] chain_next,
  input  logic [            9:0] chain_length,

  // Frame finished and its context free
  output logic             end_valid,
  output logic [CTX_W-1:0] end_ctx,
  input  logic             end_ready,

  // Completion buffer
  output logic                       cpl_rd_valid,
  output cpl_rd_req_t                cpl_rd,
  input  logic                       cpl_rd_data_valid,
  input  logic        [  DATA_W-1:0] cpl_rd_data,
  output logic                       cpl_release_valid,
  output logic        [   TAG_W-1:0] cpl_release_tag,
  output logic                       cpl_unreserve_valid,
  output logic        [CPL_LINE_W:0] cpl_unreserve_lines,

  // Ports
  output logic       port0_valid,
  output axis_beat_t port0_beat,
  input  logic       port0_ready,
  output logic       port1_valid,
  output axis_beat_t port1_beat,
  input  logic       port1_ready
);

  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned BEAT_ENTRY_W = DATA_W + BEAT_BYTES + 1;

  // Line reads in flight, the packer register and a flush of the last beat
  localparam int unsigned BEAT_SLACK = 6;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_LINES,
    STREAM_DISCARD,
    STREAM_GAP
  } stream_state_e;

  typedef struct packed {
    logic                   port;
    logic [TAG_INDEX_W-1:0] tag;
    logic [6:0]             bytes;
    logic                   read_last;
    logic                   frame_last;
  } line_meta_t;

  // ===========================================================================
  // Line reads
  // ===========================================================================

  stream_state_e                    state_q;
  logic          [       CTX_W-1:0] ctx_q;
  logic                             port_q;
  logic          [ TAG_INDEX_W-1:0] tag_q;
  logic          [             6:0] tags_left_q;
  logic          [             2:0] line_q;
  logic          [    CPL_LINE_W:0] lines_left_q;
  logic                             pipe_release;
  logic                             room;
  logic                             line_fire;
  logic                             read_last_line;
  logic                             frame_last_line;
  logic                             discard_fire;
  logic                             discard_end;
  logic          [             6:0] line_bytes;
  logic          [             2:0] read_last_index;
  logic          [BEAT_COUNT_W-1:0] beat_count      [2];

  assign start_ready = (state_q == STREAM_IDLE);
  assign chain_tag = tag_q;

  assign room            = port_q ? (beat_count[1] <= BEAT_COUNT_W'(BEAT_DEPTH - BEAT_SLACK)) :
                                    (beat_count[0] <= BEAT_COUNT_W'(BEAT_DEPTH - BEAT_SLACK));
  assign read_last_index = 3'((chain_length - 10'd1) >> 6);
  assign read_last_line = (line_q == read_last_index);
  assign frame_last_line = read_last_line && (tags_left_q == 7'd1);
  assign line_bytes = read_last_line ? 7'(chain_length - {read_last_index, 6'd0}) : 7'd64;

  // The frame's last line also retires the context
  assign line_fire = (state_q == STREAM_LINES) && room && (!frame_last_line || end_ready);
  assign discard_fire = (state_q == STREAM_DISCARD) && (tags_left_q != '0) && !pipe_release;
  assign discard_end = (state_q == STREAM_DISCARD) && (tags_left_q == '0) && end_ready;

  assign end_valid = (line_fire && frame_last_line) || discard_end;
  assign end_ctx = ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= STREAM_IDLE;
      ctx_q        <= '0;
      port_q       <= 1'b0;
      tag_q        <= '0;
      tags_left_q  <= '0;
      line_q       <= '0;
      lines_left_q <= '0;
    end else begin
      case (state_q)
        STREAM_IDLE: begin
          if (start_valid) begin
            ctx_q        <= start_ctx;
            port_q       <= start_port;
            tag_q        <= start_first_tag;
            tags_left_q  <= start_tags;
            line_q       <= '0;
            lines_left_q <= start_lines_left;
            state_q      <= (start_error || start_tags == '0) ? STREAM_DISCARD : STREAM_LINES;
          end
        end

        STREAM_LINES: begin
          if (line_fire) begin
            if (!read_last_line) begin
              line_q <= line_q + 3'd1;
            end else begin
              line_q      <= '0;
              tag_q       <= chain_next;
              tags_left_q <= tags_left_q - 7'd1;
              if (tags_left_q == 7'd1) state_q <= STREAM_GAP;
            end
          end
        end

        STREAM_DISCARD: begin
          if (discard_fire) begin
            tag_q       <= chain_next;
            tags_left_q <= tags_left_q - 7'd1;
          end else if (discard_end) begin
            state_q <= STREAM_GAP;
          end
        end

        default: state_q <= STREAM_IDLE;
      endcase
    end
  end

  assign cpl_rd_valid = line_fire;
  assign cpl_rd       = '{tag: TAG_W'(tag_q), line: line_q};

  // Leftover reservation goes back with the frame's end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_unreserve_valid <= 1'b0;
      cpl_unreserve_lines <= '0;
    end else begin
      cpl_unreserve_valid <= end_valid && (lines_left_q != '0);
      cpl_unreserve_lines <= lines_left_q;
    end
  end

  // ===========================================================================
  // Read pipeline and tag release
  // ===========================================================================

  logic       meta_valid_s1;
  logic       meta_valid_s2;
  line_meta_t meta_s1;
  line_meta_t meta_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_s1 <= 1'b0;
      meta_valid_s2 <= 1'b0;
    end else begin
      meta_valid_s1 <= cpl_rd_valid;
      meta_valid_s2 <= meta_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_rd_valid) begin
      meta_s1 <= '{
        port: port_q,
        tag: tag_q,
        bytes: line_bytes,
        read_last: read_last_line,
        frame_last: frame_last_line
      };
    end
    if (meta_valid_s1) begin
      meta_s2 <= meta_s1;
    end
  end

  // A tag is freed when the data of its last line has returned
  assign pipe_release = meta_valid_s2 && meta_s2.read_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_release_valid <= 1'b0;
      cpl_release_tag   <= '0;
    end else begin
      cpl_release_valid <= pipe_release || discard_fire;
      if (pipe_release) begin
        cpl_release_tag <= TAG_W'(meta_s2.tag);
      end else if (discard_fire) begin
        cpl_release_tag <= TAG_W'(tag_q);
      end
    end
  end

  // ===========================================================================
  // Packing lines into frame beats
  // ===========================================================================

  logic              line_valid_s3;
  logic              port_s3;
  logic [       6:0] bytes_s3;
  logic              frame_last_s3;
  logic [DATA_W-1:0] line_s3;
  logic [DATA_W-1:0] pack_q;
  logic [       5:0] pack_count_q;
  logic              pack_flush_q;
  logic              pack_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_s3 <= 1'b0;
    end else begin
      line_valid_s3 <= meta_valid_s2 && cpl_rd_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_s2) begin
      port_s3       <= meta_s2.port;
      bytes_s3      <= meta_s2.bytes;
      frame_last_s3 <= meta_s2.frame_last;
      line_s3       <= cpl_rd_data;
    end
  end

  function automatic logic [BEAT_BYTES-1:0] byte_mask(logic [6:0] bytes);
    return (bytes >= 7'd64) ? '1 : BEAT_BYTES'((65'd1 << bytes) - 65'd1);
  endfunction

  logic [    DATA_W-1:0] line_masked;
  logic [    DATA_W-1:0] pack_masked;
  logic [  2*DATA_W-1:0] joined;
  logic [           7:0] total;
  logic                  push;
  logic                  push_port;
  logic [    DATA_W-1:0] push_data;
  logic [BEAT_BYTES-1:0] push_keep;
  logic                  push_last;

  // Bytes past a read's data and left from the previous frame are cleared
  always_comb begin
    line_masked = line_s3;
    pack_masked = pack_q;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (!byte_mask(bytes_s3) [b]) line_masked[b*8+:8] = '0;
      if (!byte_mask(7'(pack_count_q)) [b]) pack_masked[b*8+:8] = '0;
    end
  end

  assign joined = ({{DATA_W{1'b0}}, line_masked} << {pack_count_q, 3'b000}) |
                  {{DATA_W{1'b0}}, pack_masked};
  assign total = 8'(pack_count_q) + 8'(bytes_s3);

  // A frame's last line may leave a partial beat, flushed in the next cycle
  always_comb begin
    push      = 1'b0;
    push_port = pack_port_q;
    push_data = pack_q;
    push_keep = byte_mask(7'(pack_count_q));
    push_last = 1'b1;
    if (line_valid_s3) begin
      push_port = port_s3;
      push_data = joined[DATA_W-1:0];
      if (total >= 8'd64) begin
        push      = 1'b1;
        push_keep = '1;
        push_last = frame_last_s3 && (total == 8'd64);
      end else if (frame_last_s3) begin
        push      = 1'b1;
        push_keep = byte_mask(7'(total));
      end
    end else if (pack_flush_q) begin
      push = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count_q <= '0;
      pack_flush_q <= 1'b0;
      pack_port_q  <= 1'b0;
    end else if (line_valid_s3) begin
      pack_port_q  <= port_s3;
      pack_flush_q <= frame_last_s3 && (total > 8'd64);
      if (frame_last_s3 && total <= 8'd64) begin
        pack_count_q <= '0;
      end else begin
        pack_count_q <= 6'(total);
      end
    end else if (pack_flush_q) begin
      pack_flush_q <= 1'b0;
      pack_count_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid_s3) begin
      pack_q <= (total >= 8'd64) ? joined[2*DATA_W-1:DATA_W] : joined[DATA_W-1:0];
    end
  end

  // ===========================================================================
  // Port queues
  // ===========================================================================

  // A frame is offered once it is whole in the queue or PREFILL beats deep.
  // The engine then feeds a beat a cycle, less at most two partial lines,
  // so the frame continues without a gap.
  logic       queue_push_ready[2];
  logic       queue_valid     [2];
  logic       queue_pop       [2];
  axis_beat_t queue_beat      [2];
  logic       queue_ready     [2];
  logic       offer           [2];

  assign queue_ready[0] = port0_ready;
  assign queue_ready[1] = port1_ready;

  for (genvar p = 0; p < 2; p++) begin : g_queue
    logic       started_q;
    logic [5:0] whole_q;
    logic       whole_in;
    logic       whole_out;

    hep_fifo #(
      .WIDTH  (BEAT_ENTRY_W),
      .DEPTH  (BEAT_DEPTH),
      .USE_RAM(1'b1)
    ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push && (push_port == 1'(p))),
      .push_ready_o(queue_push_ready[p]),
      .push_data_i ({push_data, push_keep, push_last}),
      .pop_valid_o (queue_valid[p]),
      .pop_ready_i (queue_pop[p]),
      .pop_data_o  ({queue_beat[p].data, queue_beat[p].keep, queue_beat[p].last}),
      .count_o     (beat_count[p])
    );

    assign queue_beat[p].user = 1'b0;
    assign whole_in = push && (push_port == 1'(p)) && push_last;
    assign whole_out = queue_pop[p] && queue_beat[p].last;
    assign offer[p]           = queue_valid[p] &&
                                (started_q || whole_q != '0 ||
                                 beat_count[p] >= BEAT_COUNT_W'(PREFILL));
    assign queue_pop[p] = offer[p] && queue_ready[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q <= 1'b0;
        whole_q   <= '0;
      end else begin
        if (queue_pop[p]) begin
          started_q <= !queue_beat[p].last;
        end
        if (whole_in != whole_out) begin
          whole_q <= whole_in ? whole_q + 6'd1 : whole_q - 6'd1;
        end
      end
    end
  end

  assign port0_valid = offer[0];
  assign port0_beat  = queue_beat[0];
  assign port1_valid = offer[1];
  assign port1_beat  = queue_beat[1];

endmodule
