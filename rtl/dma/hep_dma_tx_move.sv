// =============================================================================
// hep_dma_tx_move.sv : completed TX reads moved into the frame buffers
// =============================================================================

module hep_dma_tx_move
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CONTEXTS    = DMA_TX_CTX,
  parameter  int unsigned DONE_DEPTH  = 128,
  parameter  int unsigned WRITE_DEPTH = 4,
  localparam int unsigned CTX_W       = $clog2(CONTEXTS),
  localparam int unsigned WRITE_W     = $clog2(WRITE_DEPTH + 1),
  localparam int unsigned MAP_W       = CTX_W + MAP_WORD_W
) (
  input logic clk,
  input logic rst_n,

  // Reads whose completions have all arrived, or that failed
  input logic                   done_valid,
  input logic [TAG_INDEX_W-1:0] done_tag,
  input logic                   done_ok,

  // Tag table
  output logic [ TAG_INDEX_W-1:0] move_tag,
  input  logic [       CTX_W-1:0] move_ctx,
  input  logic                    move_port,
  input  logic [ SPAN_LINE_W-1:0] move_span_line,
  input  logic [READ_LINES_W-1:0] move_lines,

  // Chunk map, written as frames take their chunks
  input logic                  map_write_valid,
  input logic      [MAP_W-1:0] map_write_addr,
  input map_word_t             map_write_word,

  // Completion buffer
  output logic                     cpl_rd_valid,
  output cpl_rd_req_t              cpl_rd,
  input  logic                     cpl_rd_data_valid,
  input  logic        [DATA_W-1:0] cpl_rd_data,
  output logic                     cpl_release_valid,
  output logic        [ TAG_W-1:0] cpl_release_tag,

  // Frame buffer writes of each port
  output logic [   TX_PORTS-1:0] fbuf_write_valid,
  output logic [FBUF_LINE_W-1:0] fbuf_write_line,
  output logic [     DATA_W-1:0] fbuf_write_data,
  output logic [      CTX_W-1:0] fbuf_write_ctx,
  output logic                   fbuf_write_last,
  input  logic [    WRITE_W-1:0] fbuf_write_count[TX_PORTS]
);

  typedef struct packed {
    logic [TAG_INDEX_W-1:0] tag;
    logic                   ok;
  } done_rec_t;

  typedef struct packed {
    logic [TAG_INDEX_W-1:0] tag;
    logic [CTX_W-1:0]       ctx;
    logic                   port;
    logic [1:0]             line;
    logic                   last;
  } move_stage_t;

  // ===========================================================================
  // Done events
  // ===========================================================================

  logic      done_push;
  logic      done_push_ready;
  done_rec_t done_entry;
  logic      queue_valid;
  done_rec_t queue_head;
  logic      done_head_valid;
  done_rec_t done_head;
  logic      done_pop;

  assign done_entry = '{tag: done_tag, ok: done_ok};

  // The done arrives from the boundary register, a cycle after the tracker
  // sent it. When the queue is empty it is offered to M0 in that cycle and
  // is queued only if M0 does not take it, so the move starts as early as it
  // did from the unregistered done.
  assign done_head_valid = queue_valid || done_valid;
  assign done_head       = queue_valid ? queue_head : done_entry;
  assign done_push       = done_valid && (queue_valid || !done_pop);

  hep_fifo #(
    .WIDTH($bits(done_rec_t)),
    .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(done_push),
    .push_ready_o(done_push_ready),
    .push_data_i (done_entry),
    .pop_valid_o (queue_valid),
    .pop_ready_i (done_pop),
    .pop_data_o  (queue_head),
    .count_o     ()
  );

  assign move_tag = done_head.tag;

  // ===========================================================================
  // M0: one line of the read in hand
  // ===========================================================================

  logic                           cur_valid_q;
  logic        [ TAG_INDEX_W-1:0] cur_tag_q;
  logic        [       CTX_W-1:0] cur_ctx_q;
  logic                           cur_port_q;
  logic        [ SPAN_LINE_W-1:0] cur_span_q;
  logic        [READ_LINES_W-1:0] cur_left_q;
  logic        [             2:0] cur_index_q;
  logic                           m1_valid_q;
  move_stage_t                    m1_q;
  logic                           m2_valid_q;
  move_stage_t                    m2_q;
  logic        [    TX_PORTS-1:0] room;
  logic                           issue;
  logic                           issue_last;
  logic                           load;
  logic                           m2_release;
  logic                           fail_release;

  // The two lines that may be on their way count against a port's room
  // whichever port they are for, so that the request leaves from registers
  for (genvar q = 0; q < TX_PORTS; q++) begin : g_room
    assign room[q] = 32'(fbuf_write_count[q]) + 3 <= WRITE_DEPTH;
  end

  assign issue = cur_valid_q && room[cur_port_q];
  assign issue_last = issue && (cur_left_q == READ_LINES_W'(1));
  assign m2_release = m2_valid_q && m2_q.last;

  // A failed read is released without being read, in a cycle when no moved
  // read releases its tag
  assign load = done_head_valid && (!cur_valid_q || issue_last) && !(!done_head.ok && m2_release);
  assign done_pop = load;
  assign fail_release = load && !done_head.ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= done_head.ok;
    end else if (issue_last) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_tag_q   <= done_head.tag;
      cur_ctx_q   <= move_ctx;
      cur_port_q  <= move_port;
      cur_span_q  <= move_span_line;
      cur_left_q  <= move_lines;
      cur_index_q <= '0;
    end else if (issue) begin
      cur_span_q  <= cur_span_q + 1'b1;
      cur_left_q  <= cur_left_q - 1'b1;
      cur_index_q <= cur_index_q + 1'b1;
    end
  end

  assign cpl_rd_valid = issue;
  assign cpl_rd       = '{tag: TAG_W'(cur_tag_q), line: cur_index_q};

  // ===========================================================================
  // Chunk map
  // ===========================================================================

  map_word_t                    map_word;
  logic      [SPAN_CHUNK_W-1:0] cur_chunk;

  assign cur_chunk = SPAN_CHUNK_W'(cur_span_q >> 2);

  hep_ram_1r1w #(
    .DEPTH(CONTEXTS << MAP_WORD_W),
    .WIDTH($bits(map_word_t))
  ) u_map (
    .clk         (clk),
    .read_i      (issue),
    .read_addr_i ({cur_ctx_q, cur_chunk[SPAN_CHUNK_W-1:SPAN_CHUNK_W-MAP_WORD_W]}),
    .read_data_o (map_word),
    .write_i     (map_write_valid),
    .write_addr_i(map_write_addr),
    .write_data_i(map_write_word)
  );

  // ===========================================================================
  // M1 and M2: chunk from the map, then line data from the tracker
  // ===========================================================================

  logic [CHUNK_W-1:0] m2_chunk_q;
  logic [        2:0] m1_slot_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      m1_slot_q <= cur_chunk[2:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= issue;
      m2_valid_q <= m1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m1_q <= '{
        tag: cur_tag_q,
        ctx: cur_ctx_q,
        port: cur_port_q,
        line: cur_span_q[1:0],
        last: (cur_left_q == READ_LINES_W'(1))
      };
    end
    if (m1_valid_q) begin
      m2_q       <= m1_q;
      m2_chunk_q <= map_word[m1_slot_q];
    end
  end

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_write
    assign fbuf_write_valid[q] = m2_valid_q && (m2_q.port == 1'(q));
  end

  assign fbuf_write_line = {m2_chunk_q, m2_q.line};
  assign fbuf_write_data = cpl_rd_data;
  assign fbuf_write_ctx  = m2_q.ctx;
  assign fbuf_write_last = m2_q.last;

  // ===========================================================================
  // Tag release
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_release_valid <= 1'b0;
      cpl_release_tag   <= '0;
    end else begin
      cpl_release_valid <= m2_release || fail_release;
      if (m2_release) begin
        cpl_release_tag <= TAG_W'(m2_q.tag);
      end else if (fail_release) begin
        cpl_release_tag <= TAG_W'(done_head.tag);
      end
    end
  end

endmodule
