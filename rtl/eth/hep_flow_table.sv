// =============================================================================
// hep_flow_table.sv : cuckoo flow table and maintenance engine
// =============================================================================

module hep_flow_table
  import hep_pkg::*;
  import hep_flow_table_pkg::*;
#(
  // Buckets of each sub-table, a power of two from 16 to the package's size.
  // Smaller tables are for the unit's own layout and tests.
  parameter int BUCKETS = FLOW_BUCKETS
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  func_ctrl_t                cfg_func_ctrl,
  output logic       [NUM_FUNC-1:0] flow_cfg_quiesce_ack,
  output logic       [NUM_FUNC-1:0] flow_cfg_reset_ack,
  input  logic                      cls_flow_lookup_valid,
  input  flow_key_t                 cls_flow_lookup_key,
  output logic                      flow_cls_lookup_ready,
  output logic                      flow_cls_rsp_valid,
  output flow_rsp_t                 flow_cls_rsp,
  input  reg_req_t                  mmio_reg_req,
  input  logic                      mmio_reg_req_valid,
  output logic                      reg_mmio_rsp_valid,
  output reg_rsp_t                  reg_mmio_rsp
);

  localparam int CMD_COUNT_W = $clog2(FLOW_CMD_DEPTH + 1);
  localparam int BUCKET_W = $clog2(BUCKETS);

  if (BUCKETS < 16 || BUCKETS > FLOW_BUCKETS || (BUCKETS & (BUCKETS - 1)) != 0) begin : g_size
    $error("hep_flow_table: BUCKETS must be a power of two from 16 to FLOW_BUCKETS");
  end

  logic             [   NUM_FUNC-1:0][FLOW_GEN_W-1:0] func_gen;
  logic             [   NUM_FUNC-1:0]                 func_clear;
  logic                                               regs_engine_cmd_valid;
  flow_cmd_t                                          regs_engine_cmd;
  logic             [CMD_COUNT_W-1:0]                 regs_engine_cmd_count;
  logic                                               engine_regs_cmd_pop;
  logic                                               engine_regs_result_valid;
  flow_result_rec_t                                   engine_regs_result;
  logic                                               engine_busy;
  logic                                               engine_store_req;
  logic                                               engine_store_write;
  logic             [            1:0][  BUCKET_W-1:0] engine_store_bucket;
  logic             [            1:0][  BUCKET_W-1:0] engine_store_read_bucket;
  logic             [            7:0]                 engine_store_way_mask;
  flow_entry_t                                        engine_store_entry;
  flow_key_t                                          engine_store_key;
  logic             [            2:0]                 engine_store_capture_way;
  logic                                               store_engine_grant;
  logic             [            7:0]                 store_engine_match_s5;
  logic             [            7:0]                 store_engine_stale_s5;
  logic             [            7:0]                 store_engine_occupied_s5;
  logic             [            7:0][  BUCKET_W-1:0] store_engine_alt_s5;
  flow_entry_t                                        store_engine_entry_s5;
  logic                                               engine_store_clear;
  logic                                               engine_store_query;
  logic             [            7:0][  BUCKET_W-1:0] engine_store_query_bucket;
  logic             [            7:0][ FLOW_WAYS-1:0] store_engine_query_occupied;

  // ===========================================================================
  // Boundary registers
  // ===========================================================================

  // The reset and enable bits and the register request fan out into deep
  // logic, so each is taken into a flop of its own first. Hold repair pads
  // each input path for the unit's clock tree, and behind deep logic that
  // padding left the path too little of its setup budget. The reset and
  // enable bits therefore act a cycle after the request, and a register
  // request is decoded a cycle after it arrives. The reset acknowledge still
  // takes the request from the port, in one gate ahead of its flop.
  logic     [NUM_FUNC-1:0] func_reset_q;
  logic     [NUM_FUNC-1:0] func_enable_q;
  logic                    reg_req_valid_q;
  reg_req_t                reg_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_reset_q    <= '0;
      func_enable_q   <= '0;
      reg_req_valid_q <= 1'b0;
    end else begin
      func_reset_q    <= cfg_func_ctrl.reset_req;
      func_enable_q   <= cfg_func_ctrl.enable;
      reg_req_valid_q <= mmio_reg_req_valid;
    end
  end

  // Loaded in every cycle, so that the request valid is no load enable
  always_ff @(posedge clk) begin
    reg_req_q <= mmio_reg_req;
  end

  // ===========================================================================
  // Quiesce
  // ===========================================================================

  // Lookups and commands hold no per-function context, so quiesce is
  // acknowledged at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_cfg_quiesce_ack <= '0;
    end else begin
      flow_cfg_quiesce_ack <= cfg_func_ctrl.quiesce_req;
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  hep_flow_table_regs u_regs (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pf_reset                (func_reset_q[PF_FUNC]),
    .reg_req                 (reg_req_q),
    .reg_req_valid           (reg_req_valid_q),
    .reg_mmio_rsp_valid      (reg_mmio_rsp_valid),
    .reg_mmio_rsp            (reg_mmio_rsp),
    .func_gen                (func_gen),
    .func_clear              (func_clear),
    .regs_engine_cmd_valid   (regs_engine_cmd_valid),
    .regs_engine_cmd         (regs_engine_cmd),
    .regs_engine_cmd_count   (regs_engine_cmd_count),
    .engine_regs_cmd_pop     (engine_regs_cmd_pop),
    .engine_regs_result_valid(engine_regs_result_valid),
    .engine_regs_result      (engine_regs_result)
  );

  hep_flow_table_engine #(
    .BUCKETS(BUCKETS)
  ) u_engine (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .cfg_reset_req              (cfg_func_ctrl.reset_req),
    .func_reset                 (func_reset_q),
    .func_enable                (func_enable_q),
    .flow_cfg_reset_ack         (flow_cfg_reset_ack),
    .func_gen                   (func_gen),
    .func_clear                 (func_clear),
    .regs_engine_cmd_valid      (regs_engine_cmd_valid),
    .regs_engine_cmd            (regs_engine_cmd),
    .regs_engine_cmd_count      (regs_engine_cmd_count),
    .engine_regs_cmd_pop        (engine_regs_cmd_pop),
    .engine_regs_result_valid   (engine_regs_result_valid),
    .engine_regs_result         (engine_regs_result),
    .engine_busy                (engine_busy),
    .engine_store_req           (engine_store_req),
    .engine_store_write         (engine_store_write),
    .engine_store_bucket        (engine_store_bucket),
    .engine_store_read_bucket   (engine_store_read_bucket),
    .engine_store_way_mask      (engine_store_way_mask),
    .engine_store_entry         (engine_store_entry),
    .engine_store_key           (engine_store_key),
    .engine_store_capture_way   (engine_store_capture_way),
    .store_engine_grant         (store_engine_grant),
    .store_engine_match_s5      (store_engine_match_s5),
    .store_engine_stale_s5      (store_engine_stale_s5),
    .store_engine_occupied_s5   (store_engine_occupied_s5),
    .store_engine_alt_s5        (store_engine_alt_s5),
    .store_engine_entry_s5      (store_engine_entry_s5),
    .engine_store_clear         (engine_store_clear),
    .engine_store_query         (engine_store_query),
    .engine_store_query_bucket  (engine_store_query_bucket),
    .store_engine_query_occupied(store_engine_query_occupied)
  );

  hep_flow_table_store #(
    .BUCKETS(BUCKETS)
  ) u_store (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .cls_flow_lookup_valid      (cls_flow_lookup_valid),
    .cls_flow_lookup_key        (cls_flow_lookup_key),
    .flow_cls_lookup_ready      (flow_cls_lookup_ready),
    .flow_cls_rsp_valid         (flow_cls_rsp_valid),
    .flow_cls_rsp               (flow_cls_rsp),
    .func_gen                   (func_gen),
    .engine_busy                (engine_busy),
    .engine_store_req           (engine_store_req),
    .engine_store_write         (engine_store_write),
    .engine_store_bucket        (engine_store_bucket),
    .engine_store_read_bucket   (engine_store_read_bucket),
    .engine_store_way_mask      (engine_store_way_mask),
    .engine_store_entry         (engine_store_entry),
    .engine_store_key           (engine_store_key),
    .engine_store_capture_way   (engine_store_capture_way),
    .store_engine_grant         (store_engine_grant),
    .store_engine_match_s5      (store_engine_match_s5),
    .store_engine_stale_s5      (store_engine_stale_s5),
    .store_engine_occupied_s5   (store_engine_occupied_s5),
    .store_engine_alt_s5        (store_engine_alt_s5),
    .store_engine_entry_s5      (store_engine_entry_s5),
    .engine_store_clear         (engine_store_clear),
    .engine_store_query         (engine_store_query),
    .engine_store_query_bucket  (engine_store_query_bucket),
    .store_engine_query_occupied(store_engine_query_occupied)
  );

endmodule
