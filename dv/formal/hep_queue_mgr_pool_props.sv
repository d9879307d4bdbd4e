// =============================================================================
// hep_queue_mgr_pool_props.sv : descriptor chunk ownership and counts
// =============================================================================

module hep_queue_mgr_pool_props
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter  int RINGS       = NUM_RINGS,
  parameter  int POOL_CHUNKS = CHUNKS,
  parameter  int SHARED      = SHARED_CHUNKS,
  parameter  int MAP_SLOTS   = CHUNKS_PER_RING,
  parameter  bit ASSUME_ENV  = 1'b0,
  localparam int SLOTS       = RINGS * MAP_SLOTS,
  localparam int SLOT_ID_W   = $clog2(SLOTS),
  localparam int MAP_SLOT_W  = $clog2(MAP_SLOTS),
  localparam int POOL_W      = $clog2(POOL_CHUNKS + 1),
  localparam int TOTAL_W     = $clog2(RINGS * CHUNKS_PER_RING + POOL_CHUNKS + 1)
) (
  input logic clk,
  input logic rst_n,
  input logic clear_all,

  // Free set and its pick
  input logic [POOL_CHUNKS-1:0] pool_free,
  input logic                   pool_avail,
  input logic [    CHUNK_W-1:0] pool_id,
  input logic                   pool_take,

  // Chunk flags and counts of every ring, ring 0 in the low bits
  input logic [RINGS*CHUNKS_PER_RING-1:0] chunk_valid,
  input logic [   RINGS*RING_COUNT_W-1:0] chunk_count,
  input logic [              CHUNK_W-1:0] borrowed,
  input logic                             chunk_write_valid,
  input logic [               RING_W-1:0] chunk_write_ring,
  input logic [              WSLOT_W-1:0] chunk_write_wslot,
  input logic                             chunk_write_set,

  // Chunk map writes and frees through stages 2 and 3
  input logic                        map_write_valid,
  input logic   [RING_W+WSLOT_W-1:0] map_write_addr,
  input logic   [       CHUNK_W-1:0] map_write_chunk,
  input logic                        stage2_valid,
  input stage_t                      stage2,
  input logic                        chunk_free_valid,
  input logic   [       CHUNK_W-1:0] chunk_free_id,

  // Ring stage
  input logic                    commit_free,
  input logic                    idle_free,
  input logic [      RING_W-1:0] stage_ring,
  input logic [     WSLOT_W-1:0] stage_wslot,
  input logic [     CHUNK_W-1:0] commit_chunk,
  input logic [RING_COUNT_W-1:0] stage_count
);

  // ===========================================================================
  // Chunk map and owner of each chunk
  // ===========================================================================
  // The map mirrors the store's chunk map, one entry per ring and group. The
  // owner of a chunk is the map entry that took it last, kept after its free.

  logic [  CHUNK_W-1:0] map_q      [      SLOTS];
  logic [SLOT_ID_W-1:0] owner_q    [POOL_CHUNKS];
  logic [SLOT_ID_W-1:0] write_slot;

  assign write_slot = SLOT_ID_W'(map_write_addr[RING_W+WSLOT_W-1:WSLOT_W]) * SLOT_ID_W'(MAP_SLOTS)
                    + SLOT_ID_W'(map_write_addr[WSLOT_W-1:0]);

  // Both are reset only so that simulation sees no unknown owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) map_q[s] <= '0;
      for (int c = 0; c < POOL_CHUNKS; c++) owner_q[c] <= '0;
    end else if (map_write_valid) begin
      map_q[write_slot]        <= map_write_chunk;
      owner_q[map_write_chunk] <= write_slot;
    end
  end

  // Flags with the pending write of the cycle after a stage applied
  logic [SLOTS-1:0] held;

  always_comb begin
    for (int n = 0; n < RINGS; n++) begin
      for (int w = 0; w < MAP_SLOTS; w++) begin
        held[n*MAP_SLOTS+w] = chunk_valid[n*CHUNKS_PER_RING+w];
        if (chunk_write_valid && chunk_write_ring == RING_W'(n)
            && chunk_write_wslot == WSLOT_W'(w)) begin
          held[n*MAP_SLOTS+w] = chunk_write_set;
        end
      end
    end
  end

  // ===========================================================================
  // Frees in flight
  // ===========================================================================

  logic                 free2;
  logic [  CHUNK_W-1:0] free2_id;
  logic [SLOT_ID_W-1:0] free2_slot;
  logic                 free3_q;
  logic [  CHUNK_W-1:0] free3_id_q;

  assign free2 = stage2_valid && stage2.free_chunk;
  assign free2_slot = SLOT_ID_W'(stage2.ring) * SLOT_ID_W'(MAP_SLOTS) + SLOT_ID_W'(wslot(
    stage2.index
  ));
  assign free2_id = stage2.chunk_known ? stage2.chunk : map_q[free2_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free3_q <= 1'b0;
    end else begin
      free3_q <= free2 && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    free3_id_q <= free2_id;
  end

  // ===========================================================================
  // Holders and counts
  // ===========================================================================

  logic [POOL_CHUNKS-1:0] in_flight;
  logic [POOL_CHUNKS-1:0] at_owner;
  logic [POOL_CHUNKS-1:0] single;
  logic [      SLOTS-1:0] slot_owns;
  logic [      RINGS-1:0] count_exact;
  logic [      RINGS-1:0] slots_in_map;
  logic [    TOTAL_W-1:0] free_total;
  logic [    TOTAL_W-1:0] held_total;
  logic [    TOTAL_W-1:0] empty_rings;
  logic [    TOTAL_W-1:0] borrowed_total;

  always_comb begin
    for (int c = 0; c < POOL_CHUNKS; c++) begin
      in_flight[c] = (free2 && free2_id == CHUNK_W'(c)) || (free3_q && free3_id_q == CHUNK_W'(c));
      at_owner[c] = held[owner_q[c]] && map_q[owner_q[c]] == CHUNK_W'(c);
      single[c]    = 3'(pool_free[c]) + 3'(free2 && free2_id == CHUNK_W'(c))
                   + 3'(free3_q && free3_id_q == CHUNK_W'(c)) + 3'(at_owner[c]) == 3'd1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_owns[s] = !held[s] || (32'(map_q[s]) < POOL_CHUNKS
                                  && owner_q[map_q[s][POOL_W-1:0]] == SLOT_ID_W'(s));
    end
  end

  always_comb begin
    free_total     = '0;
    held_total     = '0;
    empty_rings    = '0;
    borrowed_total = '0;
    for (int c = 0; c < POOL_CHUNKS; c++) begin
      free_total = free_total + TOTAL_W'(pool_free[c] || in_flight[c]);
    end
    for (int n = 0; n < RINGS; n++) begin
      logic [RING_COUNT_W-1:0] count;
      logic [RING_COUNT_W-1:0] flags;
      count = chunk_count[n*RING_COUNT_W+:RING_COUNT_W];
      flags = '0;
      for (int w = 0; w < MAP_SLOTS; w++) flags = flags + RING_COUNT_W'(held[n*MAP_SLOTS+w]);
      count_exact[n] = count == flags;
      slots_in_map[n] = chunk_valid[n*CHUNKS_PER_RING+:CHUNKS_PER_RING] >> MAP_SLOTS == '0
                     && !(chunk_write_valid && chunk_write_set && chunk_write_ring == RING_W'(n)
                          && 32'(chunk_write_wslot) >= MAP_SLOTS);
      held_total = held_total + TOTAL_W'(count);
      empty_rings = empty_rings + TOTAL_W'(count == '0);
      if (count != '0) borrowed_total = borrowed_total + TOTAL_W'(count - 1'b1);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic                 commit_ok;
  logic                 free_path_ok;
  logic [SLOT_ID_W-1:0] stage_slot;

  assign stage_slot   = SLOT_ID_W'(stage_ring) * SLOT_ID_W'(MAP_SLOTS) + SLOT_ID_W'(stage_wslot);
  assign commit_ok    = !commit_free || commit_chunk == map_q[stage_slot];
  assign free_path_ok = chunk_free_valid == free3_q && (!free3_q || chunk_free_id == free3_id_q);

  // Writeback records and the store stand outside the formal harness, so
  // there the two properties of their paths are assumed.
  if (ASSUME_ENV) begin : g_env_assume
    a_commit_chunk :
    assume property (@(posedge clk) !rst_n || commit_ok);
    a_free_path :
    assume property (@(posedge clk) !rst_n || free_path_ok);
  end else begin : g_env_assert
    p_commit_chunk :
    assert property (@(posedge clk) !rst_n || commit_ok);
    p_free_path :
    assert property (@(posedge clk) !rst_n || free_path_ok);
  end

  for (genvar c = 0; c < POOL_CHUNKS; c++) begin : g_chunk
    p_chunk_single :
    assert property (@(posedge clk) !rst_n || single[c]);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    p_slot_owner :
    assert property (@(posedge clk) !rst_n || slot_owns[s]);
  end

  for (genvar n = 0; n < RINGS; n++) begin : g_ring
    p_count_exact :
    assert property (@(posedge clk) !rst_n || count_exact[n]);
    p_ring_limit :
    assert property (@(posedge clk) !rst_n
      || chunk_count[n*RING_COUNT_W+:RING_COUNT_W] <= RING_COUNT_W'(CHUNKS_PER_RING));
    p_slots_in_map :
    assert property (@(posedge clk) !rst_n || slots_in_map[n]);
  end

  p_map_range :
  assert property (@(posedge clk) !rst_n || !map_write_valid
    || (32'(map_write_addr[RING_W+WSLOT_W-1:WSLOT_W]) < RINGS
        && 32'(map_write_addr[WSLOT_W-1:0]) < MAP_SLOTS && 32'(map_write_chunk) < POOL_CHUNKS));

  p_take_free :
  assert property (@(posedge clk) !rst_n || !pool_take
    || (pool_avail && 32'(pool_id) < POOL_CHUNKS && pool_free[pool_id[POOL_W-1:0]]));

  p_borrowed_exact :
  assert property (@(posedge clk) !rst_n || TOTAL_W'(borrowed) == borrowed_total);

  p_borrowed_limit :
  assert property (@(posedge clk) !rst_n || borrowed <= CHUNK_W'(SHARED));

  p_free_count :
  assert property (@(posedge clk) !rst_n || free_total + held_total == TOTAL_W'(POOL_CHUNKS));

  p_first_chunk_reserved :
  assert property (@(posedge clk) !rst_n || free_total >= empty_rings);

  p_idle_keeps_first :
  assert property (@(posedge clk) !rst_n || !idle_free || stage_count >= RING_COUNT_W'(2));

  // The free set is written with the low bits of a chunk number, so a number
  // beyond the pool would free a held chunk. Frees in flight stay in range.
  p_free_in_pool :
  assert property (@(posedge clk) !rst_n
    || ((!free2 || 32'(free2_id) < POOL_CHUNKS) && (!free3_q || 32'(free3_id_q) < POOL_CHUNKS)));

endmodule
