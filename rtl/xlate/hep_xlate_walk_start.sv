// =============================================================================
// hep_xlate_walk_start.sv : walk start stages and walk-cache probe
// =============================================================================

module hep_xlate_walk_start
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  int WALKERS    = XL_WALKERS,
  parameter  int WALK_CACHE = XL_WALK_CACHE,
  localparam int WALKER_W   = $clog2(WALKERS)
) (
  input  logic                                            clk,
  input  logic                                            rst_n,
  input  func_ctrl_t                                      cfg_func_ctrl,
  input  logic       [      NUM_FUNC-1:0]                 regs_walk_enable,
  input  logic       [      NUM_FUNC-1:0][XL_LEVEL_W-1:0] regs_walk_levels,
  input  logic       [      NUM_FUNC-1:0][  XL_PPN_W-1:0] regs_walk_root,
  input  logic       [       WALKERS-1:0]                 walk_start_waiting,
  input  logic       [       WALKERS-1:0][    FUNC_W-1:0] walk_start_func,
  input  logic       [       WALKERS-1:0][  XL_VPN_W-1:0] walk_start_vpn,
  output logic                                            start_walk_valid_b,
  output logic       [      WALKER_W-1:0]                 start_walk_id_b,
  output logic       [    XL_LEVEL_W-1:0]                 start_walk_levels_b,
  output logic       [      XL_PPN_W-1:0]                 start_walk_root_b,
  output logic                                            start_walk_disabled_b,
  output logic                                            start_walk_range_b,
  output logic                                            start_walk_use2_b,
  output logic                                            start_walk_use3_b,
  output logic                                            start_walk_leaf_b,
  output logic                                            start_walk_read_b,
  output logic                                            start_walk_write_b,
  output logic       [      XL_PPN_W-1:0]                 start_walk_ppn_b,
  input  logic                                            walk_cache_insert,
  input  logic       [        FUNC_W-1:0]                 walk_cache_insert_func,
  input  logic                                            walk_cache_insert_level2,
  input  logic       [XL_WC_PREFIX_W-1:0]                 walk_cache_insert_region,
  input  logic       [              63:0]                 walk_cache_insert_entry,
  input  logic                                            walk_cache_kill,
  input  logic       [        FUNC_W-1:0]                 walk_cache_kill_func,
  input  logic                                            walk_cache_kill_page_only,
  input  logic       [XL_WC_PREFIX_W-1:0]                 walk_cache_kill_region
);

  // ===========================================================================
  // Stages A and P
  // ===========================================================================

  // Stage A picks a starting walker, stage P probes the walk cache with its
  // page, and stage B uses the deepest hit. A walker that leaves W_START
  // before stage P is dropped from the probe, so a walker freed and started
  // again never takes the probe of its earlier page.
  logic [      WALKER_W-1:0] start_ptr_q;
  logic                      start_a_valid;
  logic [      WALKER_W-1:0] start_a_id;
  logic                      start_p_valid_q;
  logic [      WALKER_W-1:0] start_p_id_q;
  logic [        FUNC_W-1:0] probe_func_q;
  logic [XL_WC_PREFIX_W-1:0] probe_region_q;
  logic                      start_b_valid_q;
  logic [      WALKER_W-1:0] start_b_id_q;

  always_comb begin
    start_a_valid = 1'b0;
    start_a_id    = '0;
    for (int k = WALKERS - 1; k >= 0; k--) begin
      logic [WALKER_W-1:0] w;
      w = start_ptr_q + WALKER_W'(k);
      if (walk_start_waiting[w] && !(start_p_valid_q && (start_p_id_q == w)) &&
          !(start_b_valid_q && (start_b_id_q == w))) begin
        start_a_valid = 1'b1;
        start_a_id    = w;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ptr_q     <= '0;
      start_p_valid_q <= 1'b0;
      start_p_id_q    <= '0;
      start_b_valid_q <= 1'b0;
      start_b_id_q    <= '0;
    end else begin
      start_p_valid_q <= start_a_valid;
      start_p_id_q    <= start_a_id;
      start_b_valid_q <= start_p_valid_q && walk_start_waiting[start_p_id_q];
      start_b_id_q    <= start_p_id_q;
      if (start_a_valid) begin
        start_ptr_q <= start_a_id + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_a_valid) begin
      probe_func_q   <= walk_start_func[start_a_id];
      probe_region_q <= walk_start_vpn[start_a_id][XL_VPN_W-1:PT_INDEX_W];
    end
  end

  // ===========================================================================
  // Stage B: settings and the deepest cached entry
  // ===========================================================================

  // Stage B picks the deepest cached entry that the walk's levels allow
  logic [        FUNC_W-1:0] start_func;
  logic [XL_WC_PREFIX_W-1:0] start_region;
  logic [    XL_LEVEL_W-1:0] start_levels;
  logic                      start_use2;
  logic                      start_use3;
  logic                      start_leaf;
  logic                      start_read;
  logic                      start_write;
  logic [      XL_PPN_W-1:0] start_ppn;
  logic                      start_disabled;
  logic                      start_range;

  assign start_func   = walk_start_func[start_b_id_q];
  assign start_region = walk_start_vpn[start_b_id_q][XL_VPN_W-1:PT_INDEX_W];
  assign start_levels = levels_of(regs_walk_levels, start_func);

  hep_xlate_walk_cache #(
    .ENTRIES(WALK_CACHE)
  ) u_cache (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .walk_cache_probe_func    (probe_func_q),
    .walk_cache_probe_region  (probe_region_q),
    .walk_cache_levels_b      (start_levels),
    .cache_walk_use2_b        (start_use2),
    .cache_walk_use3_b        (start_use3),
    .cache_walk_leaf_b        (start_leaf),
    .cache_walk_read_b        (start_read),
    .cache_walk_write_b       (start_write),
    .cache_walk_ppn_b         (start_ppn),
    .walk_cache_insert        (walk_cache_insert),
    .walk_cache_insert_func   (walk_cache_insert_func),
    .walk_cache_insert_level2 (walk_cache_insert_level2),
    .walk_cache_insert_region (walk_cache_insert_region),
    .walk_cache_insert_entry  (walk_cache_insert_entry),
    .walk_cache_kill          (walk_cache_kill),
    .walk_cache_kill_func     (walk_cache_kill_func),
    .walk_cache_kill_page_only(walk_cache_kill_page_only),
    .walk_cache_kill_region   (walk_cache_kill_region)
  );

  assign start_disabled = (start_func == '0) || (start_func > FUNC_W'(NUM_VF)) || !flag_of(
    regs_walk_enable, start_func
  ) || (start_levels == '0) || !flag_of(
    cfg_func_ctrl.enable, start_func
  ) || !flag_of(
    cfg_func_ctrl.bus_master, start_func
  );

  always_comb begin
    case (start_levels)
      2'd1:    start_range = start_region != '0;
      2'd2:    start_range = start_region[XL_WC_PREFIX_W-1:PT_INDEX_W] != '0;
      default: start_range = 1'b0;
    endcase
  end

  assign start_walk_valid_b    = start_b_valid_q;
  assign start_walk_id_b       = start_b_id_q;
  assign start_walk_levels_b   = start_levels;
  assign start_walk_root_b     = root_of(regs_walk_root, start_func);
  assign start_walk_disabled_b = start_disabled;
  assign start_walk_range_b    = start_range;
  assign start_walk_use2_b     = start_use2;
  assign start_walk_use3_b     = start_use3;
  assign start_walk_leaf_b     = start_leaf;
  assign start_walk_read_b     = start_read;
  assign start_walk_write_b    = start_write;
  assign start_walk_ppn_b      = start_ppn;

endmodule
