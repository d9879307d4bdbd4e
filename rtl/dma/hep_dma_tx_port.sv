// =============================================================================
// hep_dma_tx_port.sv : frame buffer, free list and sender of one TX port
// =============================================================================

module hep_dma_tx_port
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CONTEXTS    = DMA_TX_CTX,
  parameter  int unsigned CHUNKS      = FBUF_CHUNKS,
  parameter  int unsigned RINGS       = 1 << RING_W,
  parameter  int unsigned WRITE_DEPTH = 4,
  localparam int unsigned CTX_W       = $clog2(CONTEXTS),
  localparam int unsigned WRITE_W     = $clog2(WRITE_DEPTH + 1),
  localparam int unsigned FUNC_SPAN   = 1 << FUNC_W
) (
  input logic clk,
  input logic rst_n,

  input logic [FUNC_SPAN-1:0] func_quiesce,

  // Chunks of admitted frames
  input  logic                           reserve_valid,
  input  logic       [CHUNK_COUNT_W-1:0] reserve_count,
  output logic       [CHUNK_COUNT_W-1:0] free_count,
  input  logic                           take_valid,
  output logic       [      CHUNK_W-1:0] take_chunk,
  input  logic                           admit_valid,
  input  logic       [      CHUNK_W-1:0] admit_record,
  input  frame_rec_t                     admit_rec,
  input  logic                           link_valid,
  input  logic       [      CHUNK_W-1:0] link_from,
  input  logic       [      CHUNK_W-1:0] link_to,

  // Chunks held behind the first frame of two rings
  input  logic [1:0][       RING_W-1:0] query_ring,
  output logic [1:0][CHUNK_COUNT_W-1:0] query_held,
  output logic [1:0]                    query_whole,
  output logic [1:0]                    query_few,

  // Frames whose reads have all moved
  input logic                       ready_valid,
  input logic         [CHUNK_W-1:0] ready_record,
  input desc_status_e               ready_status,
  input logic                       ready_count,

  // Moved lines
  input  logic                   write_valid,
  input  logic [FBUF_LINE_W-1:0] write_line,
  input  logic [     DATA_W-1:0] write_data,
  input  logic [      CTX_W-1:0] write_ctx,
  input  logic                   write_last,
  output logic [    WRITE_W-1:0] write_count,
  output logic                   stored_valid,
  output logic [      CTX_W-1:0] stored_ctx,

  // Outcomes
  output logic        finish_valid,
  output finish_rec_t finish_rec,
  input  logic        finish_ready,

  // MAC TX
  output logic       port_valid,
  output axis_beat_t port_beat,
  input  logic       port_ready
);

  logic                            pick_valid;
  logic        [      CHUNK_W-1:0] pick_record;
  frame_rec_t                      pick_rec;
  logic        [  SPAN_LINE_W-1:0] pick_lines;
  logic                            pick_take;
  logic        [      CHUNK_W-1:0] walk_chunk;
  logic        [      CHUNK_W-1:0] walk_next;
  logic                            give_valid;
  logic        [      CHUNK_W-1:0] give_chunk;
  logic                            send_give_valid;
  logic        [      CHUNK_W-1:0] send_give_chunk;
  logic        [      CHUNK_W-1:0] drop_record;
  frame_rec_t                      drop_rec;
  logic                            drop_ready;
  logic                            drop_take;
  logic        [      CHUNK_W-1:0] drop_walk_chunk;
  logic        [      CHUNK_W-1:0] drop_walk_next;
  logic                            drop_give_valid;
  logic        [      CHUNK_W-1:0] drop_give_chunk;
  logic                            send_finish_valid;
  finish_rec_t                     send_finish_rec;
  logic                            send_finish_ready;
  logic                            drop_finish_valid;
  finish_rec_t                     drop_finish_rec;
  logic                            drop_finish_ready;

  // Chunk count of the frame admitted in the next cycle
  logic        [CHUNK_COUNT_W-1:0] admit_chunks_q;

  always_ff @(posedge clk) begin
    if (reserve_valid) admit_chunks_q <= reserve_count;
  end

  // The sender's returns go first, the drop's wait for a free cycle
  assign give_valid = send_give_valid || drop_give_valid;
  assign give_chunk = send_give_valid ? send_give_chunk : drop_give_chunk;
  logic                   read_valid;
  logic [FBUF_LINE_W-1:0] read_line;
  logic [     DATA_W-1:0] read_data;

  // A buffer of fewer chunks keeps the full width of chunk numbers
  localparam int unsigned POOL_W = $clog2(CHUNKS);
  localparam int unsigned POOL_COUNT_W = $clog2(CHUNKS + 1);

  logic [POOL_COUNT_W-1:0] pool_free;
  logic [      POOL_W-1:0] pool_take;

  assign free_count = CHUNK_COUNT_W'(pool_free);
  assign take_chunk = CHUNK_W'(pool_take);

  hep_dma_tx_chunk_pool #(
    .CHUNKS(CHUNKS)
  ) u_pool (
    .clk          (clk),
    .rst_n        (rst_n),
    .reserve_valid(reserve_valid),
    .reserve_count(POOL_COUNT_W'(reserve_count)),
    .free_count   (pool_free),
    .take_valid   (take_valid),
    .take_chunk   (pool_take),
    .give_valid   (give_valid),
    .give_chunk   (give_chunk[POOL_W-1:0])
  );

  hep_dma_tx_fbuf #(
    .CONTEXTS   (CONTEXTS),
    .CHUNKS     (CHUNKS),
    .WRITE_DEPTH(WRITE_DEPTH)
  ) u_fbuf (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_valid  (read_valid),
    .read_line   (read_line),
    .read_data   (read_data),
    .write_valid (write_valid),
    .write_line  (write_line),
    .write_data  (write_data),
    .write_ctx   (write_ctx),
    .write_last  (write_last),
    .write_count (write_count),
    .stored_valid(stored_valid),
    .stored_ctx  (stored_ctx)
  );

  hep_dma_tx_frames #(
    .CHUNKS(CHUNKS),
    .RINGS (RINGS)
  ) u_frames (
    .clk            (clk),
    .rst_n          (rst_n),
    .func_quiesce   (func_quiesce),
    .admit_valid    (admit_valid),
    .admit_record   (admit_record),
    .admit_rec      (admit_rec),
    .admit_chunks   (admit_chunks_q),
    .link_valid     (link_valid),
    .link_from      (link_from),
    .link_to        (link_to),
    .ready_valid    (ready_valid),
    .ready_record   (ready_record),
    .ready_status   (ready_status),
    .ready_count    (ready_count),
    .pick_valid     (pick_valid),
    .pick_record    (pick_record),
    .pick_rec       (pick_rec),
    .pick_lines     (pick_lines),
    .pick_take      (pick_take),
    .drop_record    (drop_record),
    .drop_rec       (drop_rec),
    .drop_ready     (drop_ready),
    .drop_take      (drop_take),
    .walk_chunk     (walk_chunk),
    .walk_next      (walk_next),
    .drop_walk_chunk(drop_walk_chunk),
    .drop_walk_next (drop_walk_next),
    .query_ring     (query_ring),
    .query_held     (query_held),
    .query_whole    (query_whole),
    .query_few      (query_few)
  );

  hep_dma_tx_drop u_drop (
    .clk         (clk),
    .rst_n       (rst_n),
    .drop_record (drop_record),
    .drop_rec    (drop_rec),
    .drop_ready  (drop_ready),
    .drop_take   (drop_take),
    .walk_chunk  (drop_walk_chunk),
    .walk_next   (drop_walk_next),
    .send_give   (send_give_valid),
    .give_valid  (drop_give_valid),
    .give_chunk  (drop_give_chunk),
    .finish_valid(drop_finish_valid),
    .finish_rec  (drop_finish_rec),
    .finish_ready(drop_finish_ready)
  );

  hep_dma_tx_send u_send (
    .clk            (clk),
    .rst_n          (rst_n),
    .func_quiesce   (func_quiesce),
    .pick_valid     (pick_valid),
    .pick_record    (pick_record),
    .pick_rec       (pick_rec),
    .pick_lines     (pick_lines),
    .pick_take      (pick_take),
    .walk_chunk     (walk_chunk),
    .walk_next      (walk_next),
    .give_valid     (send_give_valid),
    .give_chunk     (send_give_chunk),
    .fbuf_read_valid(read_valid),
    .fbuf_read_line (read_line),
    .fbuf_read_data (read_data),
    .finish_valid   (send_finish_valid),
    .finish_rec     (send_finish_rec),
    .finish_ready   (send_finish_ready),
    .port_valid     (port_valid),
    .port_beat      (port_beat),
    .port_ready     (port_ready)
  );

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  // Sent and dropped frames take turns
  logic finish_prefer_drop_q;
  logic finish_from_drop;

  assign finish_from_drop  = drop_finish_valid && (finish_prefer_drop_q || !send_finish_valid);
  assign finish_valid      = send_finish_valid || drop_finish_valid;
  assign finish_rec        = finish_from_drop ? drop_finish_rec : send_finish_rec;
  assign drop_finish_ready = finish_ready && finish_from_drop;
  assign send_finish_ready = finish_ready && !finish_from_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_prefer_drop_q <= 1'b0;
    end else if (finish_valid && finish_ready) begin
      finish_prefer_drop_q <= !finish_from_drop;
    end
  end

endmodule
