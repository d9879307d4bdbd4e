// =============================================================================
// hep_xlate_walk_cache.sv : cached upper-level table entries
// =============================================================================

module hep_xlate_walk_cache
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  int ENTRIES = XL_WALK_CACHE,
  localparam int INDEX_W = $clog2(ENTRIES)
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic [        FUNC_W-1:0] walk_cache_probe_func,
  input  logic [XL_WC_PREFIX_W-1:0] walk_cache_probe_region,
  input  logic [    XL_LEVEL_W-1:0] walk_cache_levels_b,
  output logic                      cache_walk_use2_b,
  output logic                      cache_walk_use3_b,
  output logic                      cache_walk_leaf_b,
  output logic                      cache_walk_read_b,
  output logic                      cache_walk_write_b,
  output logic [      XL_PPN_W-1:0] cache_walk_ppn_b,
  input  logic                      walk_cache_insert,
  input  logic [        FUNC_W-1:0] walk_cache_insert_func,
  input  logic                      walk_cache_insert_level2,
  input  logic [XL_WC_PREFIX_W-1:0] walk_cache_insert_region,
  input  logic [              63:0] walk_cache_insert_entry,
  input  logic                      walk_cache_kill,
  input  logic [        FUNC_W-1:0] walk_cache_kill_func,
  input  logic                      walk_cache_kill_page_only,
  input  logic [XL_WC_PREFIX_W-1:0] walk_cache_kill_region
);

  // Walk-cache entry: a level-3 or level-2 table entry, non-leaf or large leaf
  typedef struct packed {
    logic [FUNC_W-1:0]         func;
    logic                      level2;
    logic [XL_WC_PREFIX_W-1:0] prefix;
    logic                      leaf;
    logic                      read;
    logic                      write;
    logic [XL_PPN_W-1:0]       ppn;
  } walk_entry_t;

  // Walk-cache prefix of a page: its 2 MB region, or its 1 GB region in the
  // upper bits. The argument is the page number above the level-1 index.
  function automatic logic [XL_WC_PREFIX_W-1:0] prefix_of(logic [XL_WC_PREFIX_W-1:0] region,
                                                          logic level2);
    return level2 ? region : {region[XL_WC_PREFIX_W-1:PT_INDEX_W], PT_INDEX_W'(0)};
  endfunction

  logic        [ENTRIES-1:0] wc_valid_q;
  walk_entry_t               wc_q         [ENTRIES];
  logic        [ENTRIES-1:0] wc_written_q;

  // ===========================================================================
  // Probe, stage A to stage B
  // ===========================================================================

  logic        [ENTRIES-1:0] hit2_q;
  logic        [ENTRIES-1:0] hit3_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      hit2_q[e] <= wc_valid_q[e] && wc_q[e].level2 && (wc_q[e].func == walk_cache_probe_func) &&
          (wc_q[e].prefix == prefix_of(
        walk_cache_probe_region, 1'b1
      ));
      hit3_q[e] <= wc_valid_q[e] && !wc_q[e].level2 &&
          (wc_q[e].func == walk_cache_probe_func) &&
          (wc_q[e].prefix == prefix_of(
        walk_cache_probe_region, 1'b0
      ));
    end
  end

  // Stage B picks the deepest cached entry that the walk's levels allow. An
  // entry killed or replaced since the probe no longer counts.
  logic [ENTRIES-1:0] hit2;
  logic [ENTRIES-1:0] hit3;
  logic [INDEX_W-1:0] idx2;
  logic [INDEX_W-1:0] idx3;
  logic [INDEX_W-1:0] idx;

  assign hit2 = hit2_q & wc_valid_q & ~wc_written_q;
  assign hit3 = hit3_q & wc_valid_q & ~wc_written_q;

  always_comb begin
    idx2 = '0;
    idx3 = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (hit2[e]) idx2 = INDEX_W'(e);
      if (hit3[e]) idx3 = INDEX_W'(e);
    end
  end

  assign cache_walk_use2_b  = (walk_cache_levels_b >= 2'd2) && (hit2 != '0);
  assign cache_walk_use3_b  = !cache_walk_use2_b && (walk_cache_levels_b == 2'd3) && (hit3 != '0);
  assign idx                = cache_walk_use2_b ? idx2 : idx3;
  assign cache_walk_leaf_b  = wc_q[idx].leaf;
  assign cache_walk_read_b  = wc_q[idx].read;
  assign cache_walk_write_b = wc_q[idx].write;
  assign cache_walk_ppn_b   = wc_q[idx].ppn;

  // ===========================================================================
  // Insert and kill
  // ===========================================================================

  walk_entry_t               wc_new;
  logic        [INDEX_W-1:0] wc_victim;
  logic        [INDEX_W-1:0] wc_rr_q;
  logic        [ENTRIES-1:0] wc_kill;

  assign wc_new = '{
      func: walk_cache_insert_func,
      level2: walk_cache_insert_level2,
      prefix: prefix_of(walk_cache_insert_region, walk_cache_insert_level2),
      leaf: walk_cache_insert_entry[PTE_LEAF],
      read: walk_cache_insert_entry[PTE_READ],
      write: walk_cache_insert_entry[PTE_WRITE],
      ppn: walk_cache_insert_entry[PHYS_ADDR_W-1:PAGE_SHIFT]
    };

  always_comb begin
    wc_victim = wc_rr_q;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!wc_valid_q[e]) begin
        wc_victim = INDEX_W'(e);
      end
    end
  end

  // A page command kills the entries whose region holds the page, a raise
  // every entry of the function.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      wc_kill[e] = walk_cache_kill && (wc_q[e].func == walk_cache_kill_func) &&
          (!walk_cache_kill_page_only ||
           (wc_q[e].prefix == prefix_of(walk_cache_kill_region, wc_q[e].level2)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_valid_q   <= '0;
      wc_written_q <= '0;
      wc_rr_q      <= '0;
    end else begin
      wc_written_q <= walk_cache_insert ? (ENTRIES'(1) << wc_victim) : '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (walk_cache_insert && (wc_victim == INDEX_W'(e))) begin
          wc_valid_q[e] <= 1'b1;
        end else if (wc_kill[e]) begin
          wc_valid_q[e] <= 1'b0;
        end
      end
      if (walk_cache_insert) begin
        wc_rr_q <= wc_rr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_cache_insert) begin
      wc_q[wc_victim] <= wc_new;
    end
  end

endmodule
