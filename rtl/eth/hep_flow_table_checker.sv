// =============================================================================
// hep_flow_table_checker.sv : assertions bound to hep_flow_table
// =============================================================================

`ifndef SYNTHESIS

module hep_flow_table_checker
  import hep_pkg::*;
#(
  parameter int BUCKET_W = FLOW_BUCKET_W
) (
  input logic                                        clk,
  input logic                                        rst_n,
  input func_ctrl_t                                  cfg_func_ctrl,
  input logic       [  NUM_FUNC-1:0]                 func_reset,
  input logic       [  NUM_FUNC-1:0]                 flow_cfg_quiesce_ack,
  input logic       [  NUM_FUNC-1:0]                 flow_cfg_reset_ack,
  input logic                                        cls_flow_lookup_valid,
  input logic                                        flow_cls_lookup_ready,
  input logic                                        flow_cls_rsp_valid,
  input logic                                        mmio_reg_req_valid,
  input logic                                        mmio_reg_req_write,
  input logic                                        reg_mmio_rsp_valid,
  input logic                                        engine_busy,
  input logic                                        engine_store_req,
  input logic                                        store_engine_grant,
  // Engine state
  input logic                                        engine_store_write,
  input logic       [  BUCKET_W-1:0]                 engine_write_bucket,
  input logic                                        engine_entry_valid,
  input logic       [FLOW_GEN_W-1:0]                 engine_entry_gen,
  input logic       [    FUNC_W-1:0]                 engine_entry_func,
  input logic       [           2:0]                 engine_phase,
  input logic                                        engine_eval,
  input logic       [           7:0]                 engine_stale_s5,
  input logic       [FLOW_GEN_W-1:0]                 engine_stamp,
  input logic       [  NUM_FUNC-1:0][FLOW_GEN_W-1:0] engine_gen,
  input logic                                        sweep_active,
  input logic       [  BUCKET_W-1:0]                 sweep_bucket,
  input logic       [  NUM_FUNC-1:0]                 reset_done,
  input logic       [  NUM_FUNC-1:0]                 raise_allowed,
  input logic                                        engine_query,
  input logic                                        update_pending
);

  // Engine phase encoding, as in hep_flow_table_engine
  localparam logic [2:0] PHASE_MOVE = 3'd3;
  localparam logic [2:0] PHASE_FINAL = 3'd4;
  localparam logic [2:0] PHASE_SWEEP = 3'd5;

  // Longest sweep pass, from the specification, section Flow table
  localparam int SWEEP_PASS_MAX = 49_152;

  localparam int LOOKUP_LATENCY = 6;
  localparam int READ_LATENCY = 3;

  logic lookup_accept;
  logic register_read;
  logic engine_waiting;

  assign lookup_accept  = cls_flow_lookup_valid && flow_cls_lookup_ready;
  assign register_read  = mmio_reg_req_valid && !mmio_reg_req_write;
  assign engine_waiting = engine_busy && engine_store_req && !store_engine_grant;

  // Control known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {
      flow_cls_lookup_ready,
      flow_cls_rsp_valid,
      reg_mmio_rsp_valid,
      flow_cfg_reset_ack,
      flow_cfg_quiesce_ack
    }
  ));

  // One response per lookup, in order, at a fixed latency
  a_lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_accept |-> ##LOOKUP_LATENCY flow_cls_rsp_valid);

  a_response_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##LOOKUP_LATENCY flow_cls_rsp_valid |-> $past(
    lookup_accept, LOOKUP_LATENCY
  ));

  // Ready falls in one cycle of four at most
  a_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !flow_cls_lookup_ready |=> flow_cls_lookup_ready [* 3]);

  a_ready_needs_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !flow_cls_lookup_ready |-> engine_busy);

  // A busy engine reaches the RAMs within seven cycles
  a_engine_slot :
  assert property (@(posedge clk) disable iff (!rst_n) engine_waiting [* 7] |=> !engine_waiting);

  a_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n) store_engine_grant |-> engine_store_req);

  // The engine's occupancy query meets no update still on its way to the flops
  a_query_settled :
  assert property (@(posedge clk) disable iff (!rst_n) engine_query |-> !update_pending);

  // Every register read answered once, at a fixed latency
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    register_read |-> ##READ_LATENCY reg_mmio_rsp_valid);

  a_response_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##READ_LATENCY reg_mmio_rsp_valid |-> $past(
    register_read, READ_LATENCY
  ));

  // Acknowledges only while or just after their request
  a_reset_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (flow_cfg_reset_ack & ~$past(
    cfg_func_ctrl.reset_req
  )) == '0);

  a_quiesce_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (flow_cfg_quiesce_ack & ~$past(
    cfg_func_ctrl.quiesce_req
  )) == '0);

  // A raised reset acknowledge holds while its request stays high
  a_reset_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(
    flow_cfg_reset_ack & cfg_func_ctrl.reset_req
  ) & ~flow_cfg_reset_ack) == '0);

  // ===========================================================================
  // Generations and the sweep
  // ===========================================================================

  logic engine_write;
  logic sweep_read;
  logic sweep_open_q;

  assign engine_write = store_engine_grant && engine_store_write;
  assign sweep_read   = store_engine_grant && !engine_store_write && (engine_phase == PHASE_SWEEP);

  // A sweep read stays open until its clear, or until the compare finds
  // nothing to clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_open_q <= 1'b0;
    end else if (sweep_read) begin
      sweep_open_q <= 1'b1;
    end else if (engine_write || (engine_eval && (engine_stale_s5 == '0)) ||
                 func_reset[PF_FUNC]) begin
      sweep_open_q <= 1'b0;
    end
  end

  // Rule F4: no engine write meets a bucket between the sweep's read and
  // clear of it, except that clear
  a_sweep_not_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_open_q && engine_write |->
      (engine_phase == PHASE_SWEEP) && (engine_write_bucket == sweep_bucket));

  // Rule F5: a new entry carries the stamp of its command
  a_entry_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_write && (engine_phase == PHASE_FINAL) && engine_entry_valid |->
      engine_entry_gen == engine_stamp);

  // Rule F6: a move copies only entries of the current generation
  a_move_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_write && (engine_phase == PHASE_MOVE) && engine_entry_valid |->
      engine_entry_gen == engine_gen[engine_entry_func]);

  // A function reset never waits for the sweep. The unit acts on its
  // registered copy of the requests.
  a_raise_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !func_reset[PF_FUNC] |-> ((func_reset & ~reset_done & ~raise_allowed) == '0));

  int unsigned sweep_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycles_q <= 0;
    end else begin
      sweep_cycles_q <= sweep_active ? sweep_cycles_q + 1 : 0;
    end
  end

  a_sweep_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_cycles_q <= SWEEP_PASS_MAX);

endmodule

bind hep_flow_table hep_flow_table_checker #(
  .BUCKET_W(BUCKET_W)
) u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg_func_ctrl        (cfg_func_ctrl),
  .func_reset           (func_reset_q),
  .flow_cfg_quiesce_ack (flow_cfg_quiesce_ack),
  .flow_cfg_reset_ack   (flow_cfg_reset_ack),
  .cls_flow_lookup_valid(cls_flow_lookup_valid),
  .flow_cls_lookup_ready(flow_cls_lookup_ready),
  .flow_cls_rsp_valid   (flow_cls_rsp_valid),
  .mmio_reg_req_valid   (mmio_reg_req_valid),
  .mmio_reg_req_write   (mmio_reg_req.write),
  .reg_mmio_rsp_valid   (reg_mmio_rsp_valid),
  .engine_busy          (engine_busy),
  .engine_store_req     (engine_store_req),
  .store_engine_grant   (store_engine_grant),
  .engine_store_write   (u_engine.engine_store_write),
  .engine_write_bucket  (u_engine.write_bucket_q[0]),
  .engine_entry_valid   (u_engine.engine_store_entry.valid),
  .engine_entry_gen     (u_engine.engine_store_entry.gen),
  .engine_entry_func    (u_engine.engine_store_entry.key.func),
  .engine_phase         (u_engine.phase_q),
  .engine_eval          (u_engine.state_q == 4'd5),
  .engine_stale_s5      (u_engine.store_engine_stale_s5),
  .engine_stamp         (u_engine.cmd_q.stamp),
  .engine_gen           (u_engine.gen_q),
  .sweep_active         (u_engine.sweep_active_q),
  .sweep_bucket         (u_engine.sweep_bucket_q),
  .reset_done           (u_engine.u_gen.reset_done_q),
  .raise_allowed        (u_engine.u_gen.raise_allowed),
  .engine_query         (u_engine.engine_store_query),
  .update_pending       (u_store.update_write_q || u_store.update_clear_q)
);

`endif
