// =============================================================================
// hep_dma_tx_frames.sv : frame records and ring order of one TX port
// =============================================================================

module hep_dma_tx_frames
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CHUNKS    = FBUF_CHUNKS,
  parameter  int unsigned RINGS     = 1 << RING_W,
  localparam int unsigned REC_W     = $clog2(CHUNKS),
  localparam int unsigned SLOT_W    = $clog2(RINGS),
  localparam int unsigned FUNC_SPAN = 1 << FUNC_W
) (
  input logic clk,
  input logic rst_n,

  input logic [FUNC_SPAN-1:0] func_quiesce,

  // Frame admitted, named by its first chunk
  input logic                           admit_valid,
  input logic       [      CHUNK_W-1:0] admit_record,
  input frame_rec_t                     admit_rec,
  input logic       [CHUNK_COUNT_W-1:0] admit_chunks,

  // Later chunks linked as the frame takes them
  input logic               link_valid,
  input logic [CHUNK_W-1:0] link_from,
  input logic [CHUNK_W-1:0] link_to,

  // Every read of the frame moved, or the frame failed
  input logic                       ready_valid,
  input logic         [CHUNK_W-1:0] ready_record,
  input desc_status_e               ready_status,
  input logic                       ready_count,

  // Next frame to send, or to drop in its turn
  output logic                         pick_valid,
  output logic       [    CHUNK_W-1:0] pick_record,
  output frame_rec_t                   pick_rec,
  output logic       [SPAN_LINE_W-1:0] pick_lines,
  input  logic                         pick_take,

  // Frame of a quiescing function to free outside the send order
  output logic       [CHUNK_W-1:0] drop_record,
  output frame_rec_t               drop_rec,
  input  logic                     drop_ready,
  output logic                     drop_take,

  // Chunk chains
  input  logic [CHUNK_W-1:0] walk_chunk,
  output logic [CHUNK_W-1:0] walk_next,
  input  logic [CHUNK_W-1:0] drop_walk_chunk,
  output logic [CHUNK_W-1:0] drop_walk_next,

  // Chunks held by the frames behind the first of two rings, for admission
  input  logic [1:0][       RING_W-1:0] query_ring,
  output logic [1:0][CHUNK_COUNT_W-1:0] query_held,
  output logic [1:0]                    query_whole,
  output logic [1:0]                    query_few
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

  // Lines of each frame's span in the buffer, counted at admission so that
  // the sender's pick carries no adder
  logic [SPAN_LINE_W-1:0] rec_lines_q[CHUNKS];
  logic [  FRAME_LEN_W:0] admit_span_end;
  logic [SPAN_LINE_W-1:0] admit_lines;

  assign admit_span_end = (FRAME_LEN_W + 1)'(admit_rec.line_offset) +
                          (FRAME_LEN_W + 1)'(admit_rec.length);
  assign admit_lines    = SPAN_LINE_W'((admit_span_end + (FRAME_LEN_W + 1)'(63)) >> 6);

  // ===========================================================================
  // Take
  // ===========================================================================

  // A frame leaves its records and its ring one cycle after the sender or the
  // drop takes it. The pick then reaches the records and the ring flags from
  // a register.
  logic               take_valid_q;
  logic [CHUNK_W-1:0] take_record_q;
  logic [  REC_W-1:0] take_index;
  logic [ SLOT_W-1:0] take_ring_q;
  logic               take_more;
  logic [CHUNK_W-1:0] take_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
    end else begin
      take_valid_q <= pick_take || drop_take;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      take_record_q <= pick_record;
      take_ring_q   <= pick_rec.ring[SLOT_W-1:0];
    end else if (drop_take) begin
      take_record_q <= drop_record;
      take_ring_q   <= drop_rec.ring[SLOT_W-1:0];
    end
  end

  assign take_index = take_record_q[REC_W-1:0];
  assign take_more  = rec_more_q[take_index];
  assign take_next  = rec_next_q[take_index];

  // ===========================================================================
  // Ring order
  // ===========================================================================

  // Each ring keeps its first and last frame on this port. A frame may
  // leave once the frame before it in its ring has started. With fewer slots
  // than rings, rings that share a slot are kept in one order, which is
  // stricter.
  logic [  RINGS-1:0] ring_live_q;
  logic [CHUNK_W-1:0] ring_tail_q  [RINGS];
  logic [  REC_W-1:0] ring_first_q [RINGS];
  logic [ SLOT_W-1:0] admit_ring;
  logic [CHUNK_W-1:0] admit_tail;
  logic               tail_leaving;
  logic               behind;

  assign admit_ring   = admit_rec.ring[SLOT_W-1:0];
  assign admit_tail   = ring_tail_q[admit_ring];
  assign tail_leaving = take_valid_q && (take_record_q == admit_tail);
  assign behind       = ring_live_q[admit_ring] && !tail_leaving;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_live_q <= '0;
    end else begin
      if (take_valid_q && !take_more && ring_tail_q[take_ring_q] == take_record_q) begin
        ring_live_q[take_ring_q] <= 1'b0;
      end
      if (admit_valid) begin
        ring_live_q[admit_ring] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid_q && take_more) begin
      ring_first_q[take_ring_q] <= take_next[REC_W-1:0];
    end
    if (admit_valid) begin
      ring_tail_q[admit_ring] <= admit_record;
      if (!behind) ring_first_q[admit_ring] <= admit_record[REC_W-1:0];
    end
  end

  // ===========================================================================
  // Chunks held per ring
  // ===========================================================================

  // Each ring counts the chunks of its frames admitted, modulo 256, and each
  // record keeps that count after its own chunks. The chunks of the frames
  // behind a ring's first frame are then the ring's count less the first
  // frame's, without an adder per ring.
  logic [CHUNK_COUNT_W-1:0] ring_admitted_q[      RINGS];
  logic [CHUNK_COUNT_W-1:0] rec_mark_q     [     CHUNKS];
  logic [CHUNK_COUNT_W-1:0] admit_mark;

  assign admit_mark = ring_admitted_q[admit_ring] + admit_chunks;

  for (genvar g = 0; g < RINGS; g++) begin : g_ring_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_admitted_q[g] <= '0;
      end else if (admit_valid && admit_ring == SLOT_W'(g)) begin
        ring_admitted_q[g] <= admit_mark;
      end
    end
  end

  // While a take of the ring is under way the first frame is about to move,
  // so it counts as not whole and the count still includes the next frame
  for (genvar h = 0; h < 2; h++) begin : g_query
    logic [ SLOT_W-1:0] slot;
    logic [  REC_W-1:0] first;
    logic [  REC_W-1:0] second;
    logic               live;

    assign slot           = query_ring[h][SLOT_W-1:0];
    assign first          = ring_first_q[slot];
    assign second         = rec_next_q[first][REC_W-1:0];
    assign live           = ring_live_q[slot];
    assign query_held[h]  = live ? ring_admitted_q[slot] - rec_mark_q[first] : '0;
    assign query_whole[h] = live && rec_ready_q[first] && !(take_valid_q && take_ring_q == slot);

    // At most one frame behind the first
    assign query_few[h] = !(live && rec_more_q[first] && rec_more_q[second]);

    // Rings that share a slot share its counts
    if (SLOT_W < RING_W) begin : g_unused_ring
      logic unused_query_ring;
      assign unused_query_ring = ^query_ring[h][RING_W-1:SLOT_W];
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
    assign take_here   = take_valid_q && (take_record_q == CHUNK_W'(r));
    assign link_here   = admit_valid && behind && (admit_tail == CHUNK_W'(r));
    assign follow_here = take_valid_q && take_more && (take_next == CHUNK_W'(r));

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
        rec_q[r]       <= admit_rec;
        rec_mark_q[r]  <= admit_mark;
        rec_lines_q[r] <= admit_lines;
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

  assign walk_next      = chunk_next_q[walk_chunk[REC_W-1:0]];
  assign drop_walk_next = chunk_next_q[drop_walk_chunk[REC_W-1:0]];

  // A smaller buffer never names a chunk above its own
  if (REC_W < CHUNK_W) begin : g_unused_chunk
    logic unused_walk_chunk;
    assign unused_walk_chunk = ^{walk_chunk[CHUNK_W-1:REC_W], drop_walk_chunk[CHUNK_W-1:REC_W]};
  end

  // ===========================================================================
  // Drop of quiescing frames
  // ===========================================================================

  // A scan visits one record a cycle and offers the first frame of a ring
  // whose function quiesces. After a drop it looks at the next frame of the
  // same ring, so a ring's frames go one after another.
  logic             scan_valid_q;
  logic [REC_W-1:0] scan_q;
  logic [REC_W-1:0] scan_next_q;
  logic             scan_follow_q;
  logic             drop_leaving;
  logic             drop_valid;
  logic             take_more_seen_q;
  logic [REC_W-1:0] take_next_seen_q;

  assign drop_record  = CHUNK_W'(scan_q);
  assign drop_rec     = rec_q[scan_q];
  assign drop_leaving = take_valid_q && (take_index == scan_q);
  assign drop_valid   = scan_valid_q && rec_valid_q[scan_q] && rec_ready_q[scan_q] &&
                        rec_head_q[scan_q] && func_quiesce[drop_rec.func] && !drop_leaving;
  assign drop_take = drop_valid && drop_ready && !pick_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q  <= 1'b0;
      scan_q        <= '0;
      scan_next_q   <= '0;
      scan_follow_q <= 1'b0;
    end else begin
      scan_valid_q <= 1'b1;
      if (drop_take) begin
        scan_follow_q <= 1'b1;
        scan_next_q   <= scan_q + 1'b1;
      end else if (scan_follow_q) begin
        // The followed frame's head flag is set one cycle after the take
        if (!drop_leaving) begin
          scan_follow_q <= 1'b0;
          scan_q        <= take_more_seen_q ? take_next_seen_q : scan_next_q;
        end
      end else if (!drop_valid) begin
        scan_q <= scan_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid_q && take_index == scan_q) begin
      take_more_seen_q <= take_more;
      take_next_seen_q <= take_next[REC_W-1:0];
    end
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  // The next frame to send waits in a register, so that the sender starts
  // from flops and the arbiter's grant reaches only this register. It is
  // left out of the arbitration while it waits there, and so is a frame
  // taken in the last cycle, whose flags are still set.
  logic                   next_valid_q;
  logic [     CHUNKS-1:0] next_onehot_q;
  logic [      REC_W-1:0] next_index_q;
  frame_rec_t             next_rec_q;
  logic [SPAN_LINE_W-1:0] next_lines_q;
  logic [     CHUNKS-1:0] take_onehot_q;
  logic [     CHUNKS-1:0] sendable;
  logic [     CHUNKS-1:0] grant_onehot;
  logic [      REC_W-1:0] grant_index;
  logic                   grant_valid;
  logic                   next_load;
  logic                   next_dropped;
  logic [     CHUNKS-1:0] scan_onehot;
  logic                   grant_dropped;

  assign sendable = rec_valid_q & rec_ready_q & rec_head_q & ~next_onehot_q &
                    ~(take_valid_q ? take_onehot_q : '0);

  hep_dma_tx_arbiter #(
    .COUNT(CHUNKS)
  ) u_pick_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (sendable),
    .advance     (next_load),
    .grant_valid (grant_valid),
    .grant_onehot(grant_onehot),
    .grant_index (grant_index)
  );

  // A drop of the waiting frame never meets a take by the sender, so the
  // register refills in the next cycle
  assign next_load    = grant_valid && (!next_valid_q || pick_take);
  assign next_dropped = drop_take && (scan_q == next_index_q);

  // The scan may drop the granted frame in the cycle it loads. The register
  // then stays empty, so that the sender never takes a freed record, and the
  // grant is masked bit by bit to keep the OR tree off the one-hot flags.
  assign scan_onehot   = drop_take ? CHUNKS'(1) << scan_q : '0;
  assign grant_dropped = (grant_onehot & scan_onehot) != '0;

  // The waiting frame's flag is cleared when the register empties
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q  <= 1'b0;
      next_onehot_q <= '0;
    end else if (next_load) begin
      next_valid_q  <= !grant_dropped;
      next_onehot_q <= grant_onehot & ~scan_onehot;
    end else if (pick_take || next_dropped) begin
      next_valid_q  <= 1'b0;
      next_onehot_q <= '0;
    end
  end

  // Record and line count by an AND-OR select on the one-hot grant
  frame_rec_t             grant_rec;
  logic [SPAN_LINE_W-1:0] grant_lines;

  always_comb begin
    grant_rec   = '0;
    grant_lines = '0;
    for (int r = 0; r < CHUNKS; r++) begin
      grant_rec   = grant_rec | (grant_onehot[r] ? rec_q[r] : '0);
      grant_lines = grant_lines | (grant_onehot[r] ? rec_lines_q[r] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      next_index_q <= grant_index;
      next_rec_q   <= grant_rec;
      next_lines_q <= grant_lines;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      take_onehot_q <= next_onehot_q;
    end else if (drop_take) begin
      take_onehot_q <= scan_onehot;
    end
  end

  assign pick_valid  = next_valid_q;
  assign pick_record = CHUNK_W'(next_index_q);
  assign pick_rec    = next_rec_q;
  assign pick_lines  = next_lines_q;

endmodule
