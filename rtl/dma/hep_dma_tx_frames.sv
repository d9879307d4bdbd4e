// =============================================================================
// hep_dma_tx_frames.sv : frame records and ring order of one TX port
// =============================================================================

module hep_dma_tx_frames
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CHUNKS = FBUF_CHUNKS,
  parameter  int unsigned RINGS  = 1 << RING_W,
  localparam int unsigned REC_W  = $clog2(CHUNKS),
  localparam int unsigned SLOT_W = $clog2(RINGS)
) (
  input logic clk,
  input logic rst_n,

  // Frame admitted, named by its first chunk
  input logic                     admit_valid,
  input logic       [CHUNK_W-1:0] admit_record,
  input frame_rec_t               admit_rec,

  // Later chunks linked as the frame takes them
  input logic               link_valid,
  input logic [CHUNK_W-1:0] link_from,
  input logic [CHUNK_W-1:0] link_to,

  // Every read of the frame moved, or the frame failed
  input logic                       ready_valid,
  input logic         [CHUNK_W-1:0] ready_record,
  input desc_status_e               ready_status,
  input logic                       ready_count,

  // Next frame to send or drop
  output logic                     pick_valid,
  output logic       [CHUNK_W-1:0] pick_record,
  output frame_rec_t               pick_rec,
  input  logic                     pick_take,

  // Chunk chain
  input  logic [CHUNK_W-1:0] walk_chunk,
  output logic [CHUNK_W-1:0] walk_next
);

  // ===========================================================================
  // Records
  // ===========================================================================

  frame_rec_t               rec_q         [CHUNKS];
  logic       [ CHUNKS-1:0] rec_valid_q;
  logic       [ CHUNKS-1:0] rec_ready_q;
  logic       [ CHUNKS-1:0] rec_head_q;
  logic       [ CHUNKS-1:0] rec_more_q;
  logic       [CHUNK_W-1:0] rec_next_q    [CHUNKS];
  logic       [CHUNK_W-1:0] chunk_next_q  [CHUNKS];

  // ===========================================================================
  // Ring order
  // ===========================================================================

  // Each ring keeps its last frame on this port. A frame may leave once the
  // frame before it in its ring has started. With fewer slots than rings,
  // rings that share a slot are kept in one order, which is stricter.
  logic       [  RINGS-1:0] ring_live_q;
  logic       [CHUNK_W-1:0] ring_tail_q   [ RINGS];
  logic       [ SLOT_W-1:0] admit_ring;
  logic       [ SLOT_W-1:0] pick_ring;
  logic       [CHUNK_W-1:0] admit_tail;
  logic                     tail_leaving;
  logic                     behind;
  logic                     pick_more;
  logic       [CHUNK_W-1:0] pick_next;
  logic                     end_pending_q;
  logic       [ SLOT_W-1:0] end_ring_q;
  logic       [CHUNK_W-1:0] end_record_q;
  logic                     ring_end;

  assign admit_ring   = admit_rec.ring[SLOT_W-1:0];
  assign pick_ring    = pick_rec.ring[SLOT_W-1:0];
  assign admit_tail   = ring_tail_q[admit_ring];
  assign tail_leaving = pick_take && (pick_record == admit_tail);
  assign pick_more    = rec_more_q[pick_record[REC_W-1:0]];
  assign pick_next    = rec_next_q[pick_record[REC_W-1:0]];

  // A ring's last frame ends its ring one cycle after its take, from
  // registers, so that the pick does not reach the ring flags in one cycle.
  // An admission to that ring in between already sees the ring as empty, and
  // one in the take's own cycle becomes the new tail, which stops the end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_pending_q <= 1'b0;
    end else begin
      end_pending_q <= pick_take && !pick_more;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      end_ring_q   <= pick_ring;
      end_record_q <= pick_record;
    end
  end

  assign ring_end = end_pending_q && (ring_tail_q[end_ring_q] == end_record_q);
  assign behind   = ring_live_q[admit_ring] && !tail_leaving &&
                    !(ring_end && end_ring_q == admit_ring);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_live_q <= '0;
    end else begin
      if (ring_end) begin
        ring_live_q[end_ring_q] <= 1'b0;
      end
      if (admit_valid) begin
        ring_live_q[admit_ring] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (admit_valid) begin
      ring_tail_q[admit_ring] <= admit_record;
    end
  end

  // ===========================================================================
  // Record flags
  // ===========================================================================

  for (genvar r = 0; r < CHUNKS; r++) begin : g_rec
    logic admit_here;
    logic take_here;
    logic link_here;
    logic follow_here;

    assign admit_here  = admit_valid && (admit_record == CHUNK_W'(r));
    assign take_here   = pick_take && (pick_record == CHUNK_W'(r));
    assign link_here   = admit_valid && behind && (admit_tail == CHUNK_W'(r));
    assign follow_here = pick_take && pick_more && (pick_next == CHUNK_W'(r));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_valid_q[r] <= 1'b0;
        rec_ready_q[r] <= 1'b0;
        rec_head_q[r]  <= 1'b0;
        rec_more_q[r]  <= 1'b0;
      end else begin
        if (admit_here) begin
          rec_valid_q[r] <= 1'b1;
          rec_ready_q[r] <= 1'b0;
          rec_head_q[r]  <= !behind;
          rec_more_q[r]  <= 1'b0;
        end else if (take_here) begin
          rec_valid_q[r] <= 1'b0;
          rec_ready_q[r] <= 1'b0;
          rec_head_q[r]  <= 1'b0;
          rec_more_q[r]  <= 1'b0;
        end else begin
          if (ready_valid && ready_record == CHUNK_W'(r)) begin
            rec_ready_q[r] <= 1'b1;
          end
          if (follow_here) begin
            rec_head_q[r] <= 1'b1;
          end
          if (link_here) begin
            rec_more_q[r] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (admit_here) begin
        rec_q[r] <= admit_rec;
      end else if (ready_valid && ready_record == CHUNK_W'(r)) begin
        rec_q[r].status <= ready_status;
        rec_q[r].count  <= ready_count;
      end
      if (link_here) begin
        rec_next_q[r] <= admit_record;
      end
    end

    always_ff @(posedge clk) begin
      if (link_valid && link_from == CHUNK_W'(r)) begin
        chunk_next_q[r] <= link_to;
      end
    end
  end

  assign walk_next = chunk_next_q[walk_chunk[REC_W-1:0]];

  // A smaller buffer never names a chunk above its own
  if (REC_W < CHUNK_W) begin : g_unused
    logic unused_walk_chunk;
    assign unused_walk_chunk = ^walk_chunk[CHUNK_W-1:REC_W];
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic [CHUNKS-1:0] sendable;
  logic [ REC_W-1:0] pick_index;

  assign sendable    = rec_valid_q & rec_ready_q & rec_head_q;
  assign pick_record = CHUNK_W'(pick_index);
  assign pick_rec    = rec_q[pick_index];

  hep_rr_arbiter #(
    .COUNT(CHUNKS)
  ) u_pick_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (sendable),
    .advance    (pick_take),
    .grant_valid(pick_valid),
    .grant_index(pick_index)
  );

endmodule
