// =============================================================================
// hep_dma_tx_port_checker.sv : assertions bound to hep_dma_tx_port
// =============================================================================

`ifndef SYNTHESIS

module hep_dma_tx_port_checker
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter int unsigned CHUNKS = FBUF_CHUNKS
) (
  input logic clk,
  input logic rst_n,

  // Free list
  input logic                     reserve_valid,
  input logic [CHUNK_COUNT_W-1:0] reserve_count,
  input logic [CHUNK_COUNT_W-1:0] free_count,
  input logic                     take_valid,
  input logic [      CHUNK_W-1:0] take_chunk,
  input logic                     give_valid,
  input logic [      CHUNK_W-1:0] give_chunk,

  // Frames and their chains
  input logic               admit_valid,
  input logic [CHUNK_W-1:0] admit_record,
  input logic [ RING_W-1:0] admit_ring,
  input logic               link_valid,
  input logic [CHUNK_W-1:0] link_from,
  input logic [CHUNK_W-1:0] link_to,
  input logic               pick_take,
  input logic [CHUNK_W-1:0] pick_record,
  input logic [ RING_W-1:0] pick_ring,
  input logic               pick_ready,

  // Frame buffer and MAC TX
  input logic       write_valid,
  input logic       write_room,
  input logic       beat_push,
  input logic       beat_room,
  input logic       port_valid,
  input logic       port_ready,
  input axis_beat_t port_beat
);

  localparam int unsigned RINGS = 1 << RING_W;
  localparam int unsigned OWNED_W = CHUNK_COUNT_W + 1;

  // ===========================================================================
  // Free list and owners
  // ===========================================================================

  // A chunk outside the list belongs to the frame named by its first chunk
  logic [FBUF_CHUNKS-1:0] owned_q;
  logic [    CHUNK_W-1:0] owner_q          [FBUF_CHUNKS];
  logic [CHUNK_COUNT_W:0] promised_q;
  logic [    OWNED_W-1:0] owned_count;
  logic                   sending_q;
  logic [    CHUNK_W-1:0] sending_q_record;

  always_comb begin
    owned_count = '0;
    for (int c = 0; c < FBUF_CHUNKS; c++) owned_count = owned_count + OWNED_W'(owned_q[c]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q    <= '0;
      promised_q <= '0;
    end else begin
      if (give_valid) owned_q[give_chunk] <= 1'b0;
      if (take_valid) owned_q[take_chunk] <= 1'b1;
      promised_q <= promised_q + (reserve_valid ? (CHUNK_COUNT_W + 1)'(reserve_count) : '0) -
                    (CHUNK_COUNT_W + 1)'(take_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) owner_q[take_chunk] <= reserve_valid ? take_chunk : owner_q[link_from];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
    end else if (pick_take) begin
      sending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) sending_q_record <= pick_record;
  end

  // A chunk is taken from the list only when promised and free, and comes back
  // once, from the frame that owns it
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve_valid |-> reserve_count != '0 && reserve_count <= free_count);

  a_take_promised :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_valid |-> (promised_q != '0 || reserve_valid) && !owned_q[take_chunk]);

  a_give_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    give_valid |-> owned_q[give_chunk] && !(take_valid && take_chunk == give_chunk));

  a_give_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
    give_valid |-> sending_q && owner_q[give_chunk] == sending_q_record);

  // Free, promised and owned chunks add up to the buffer
  a_counts_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(free_count) + 32'(promised_q) + 32'(owned_count) == CHUNKS);

  a_link_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_valid |-> owned_q[link_from] && take_valid && link_to == take_chunk);

  // ===========================================================================
  // Ring order
  // ===========================================================================

  // Each record carries its place in its ring on this port, and frames start
  // in that order
  logic [15:0] ring_admitted_q[      RINGS];
  logic [15:0] ring_taken_q   [      RINGS];
  logic [15:0] record_place_q [FBUF_CHUNKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RINGS; r++) begin
        ring_admitted_q[r] <= '0;
        ring_taken_q[r]    <= '0;
      end
    end else begin
      if (admit_valid) ring_admitted_q[admit_ring] <= ring_admitted_q[admit_ring] + 1'b1;
      if (pick_take) ring_taken_q[pick_ring] <= ring_taken_q[pick_ring] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_valid) record_place_q[admit_record] <= ring_admitted_q[admit_ring];
  end

  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_take |-> record_place_q[pick_record] == ring_taken_q[pick_ring]);

  // Only a frame whose reads have all moved is sent
  a_pick_whole :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> pick_ready);

  // ===========================================================================
  // Queues and MAC TX
  // ===========================================================================

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_room);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_room);

  a_port_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_valid && !port_ready |=> port_valid && $stable(
    port_beat
  ));

  // No idle beat inside a frame
  a_port_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_valid && port_ready && !port_beat.last |=> port_valid);

endmodule

bind hep_dma_tx_port hep_dma_tx_port_checker #(
  .CHUNKS(CHUNKS)
) u_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .reserve_valid(reserve_valid),
  .reserve_count(reserve_count),
  .free_count   (free_count),
  .take_valid   (take_valid),
  .take_chunk   (take_chunk),
  .give_valid   (give_valid),
  .give_chunk   (give_chunk),
  .admit_valid  (admit_valid),
  .admit_record (admit_record),
  .admit_ring   (admit_rec.ring),
  .link_valid   (link_valid),
  .link_from    (link_from),
  .link_to      (link_to),
  .pick_take    (pick_take),
  .pick_record  (pick_record),
  .pick_ring    (pick_rec.ring),
  .pick_ready   (u_frames.rec_ready_q[u_frames.pick_index] &&
                 u_frames.rec_head_q[u_frames.pick_index]),
  .write_valid  (write_valid),
  .write_room   (u_fbuf.write_push_ready),
  .beat_push    (u_send.push),
  .beat_room    (u_send.queue_push_ready),
  .port_valid   (port_valid),
  .port_ready   (port_ready),
  .port_beat    (port_beat)
);

`endif
