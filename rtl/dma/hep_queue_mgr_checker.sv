// =============================================================================
// hep_queue_mgr_checker.sv : queue manager handshakes and invariants
// =============================================================================

module hep_queue_mgr_checker
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int SHARED = SHARED_CHUNKS
) (
  input logic                         clk,
  input logic                         rst_n,
  input func_ctrl_t                   cfg_func_ctrl,
  input logic          [NUM_FUNC-1:0] qmgr_cfg_reset_ack,
  input logic                         qmgr_tlptx_wb_valid,
  input egress_req_t                  qmgr_tlptx_wb,
  input logic                         tlptx_qmgr_wb_ready,
  input logic                         qmgr_tlptx_wb_data_valid,
  input egress_data_t                 qmgr_tlptx_wb_data,
  input logic                         tlptx_qmgr_wb_data_ready,
  input logic                         qmgr_tlptx_rd_valid,
  input egress_req_t                  qmgr_tlptx_rd,
  input logic                         tlptx_qmgr_rd_ready,
  input logic                         qmgr_cpl_alloc_valid,
  input tag_alloc_req_t               qmgr_cpl_alloc,
  input logic                         cpl_qmgr_alloc_ready,
  input logic                         qmgr_xlate_req_valid,
  input xlate_req_t                   qmgr_xlate_req,
  input logic                         xlate_qmgr_req_ready,
  input logic                         dmarx_qmgr_desc_req_valid,
  input desc_req_t                    dmarx_qmgr_desc_req,
  input logic                         qmgr_dmarx_desc_req_ready,
  input logic                         qmgr_dmarx_desc_rsp_valid,
  input desc_rsp_t                    qmgr_dmarx_desc_rsp,
  input logic                         qmgr_dmatx_desc_valid,
  input tx_desc_t                     qmgr_dmatx_desc,
  input logic                         dmatx_qmgr_desc_ready,
  input logic                         qmgr_irq_event_valid,
  input irq_event_t                   qmgr_irq_event,
  input logic                         irq_qmgr_event_ready,
  input logic                         qmgr_stats_count_valid,
  input logic          [  FUNC_W-1:0] qmgr_stats_count_func,
  input reg_req_t                     mmio_reg_req,
  input logic                         mmio_reg_req_valid,
  input logic                         reg_mmio_rsp_valid,
  input logic                         commit_done_ok,
  input logic                         commit_in_range,
  input logic           [CHUNK_W-1:0] borrowed,
  input logic                         irq_push_valid,
  input logic                         irq_push_ready,
  input logic                         tx_push_valid,
  input logic                         tx_push_ready
);

  // ===========================================================================
  // Handshake stability
  // ===========================================================================

  a_tlptx_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_wb_valid && !tlptx_qmgr_wb_ready
    |=> qmgr_tlptx_wb_valid && $stable(
    qmgr_tlptx_wb
  ));

  a_tlptx_wb_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_wb_data_valid && !tlptx_qmgr_wb_data_ready
    |=> qmgr_tlptx_wb_data_valid && $stable(
    qmgr_tlptx_wb_data
  ));

  a_tlptx_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_rd_valid && !tlptx_qmgr_rd_ready
    |=> qmgr_tlptx_rd_valid && $stable(
    qmgr_tlptx_rd
  ));

  // A tag is asked for only in a cycle in which the tracker offers one
  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_cpl_alloc_valid |-> cpl_qmgr_alloc_ready);

  // Each egress port carries one TLP class
  a_tlptx_wb_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_wb_valid |-> qmgr_tlptx_wb.kind == EG_MEM_WR);

  a_tlptx_rd_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_rd_valid |-> qmgr_tlptx_rd.kind == EG_MEM_RD);

  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_cpl_alloc_valid && !cpl_qmgr_alloc_ready
    |=> qmgr_cpl_alloc_valid && $stable(
    qmgr_cpl_alloc
  ));

  a_xlate_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_xlate_req_valid && !xlate_qmgr_req_ready
    |=> qmgr_xlate_req_valid && $stable(
    qmgr_xlate_req
  ));

  a_tx_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_dmatx_desc_valid && !dmatx_qmgr_desc_ready
    |=> qmgr_dmatx_desc_valid && $stable(
    qmgr_dmatx_desc
  ));

  a_irq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_irq_event_valid && !irq_qmgr_event_ready
    |=> qmgr_irq_event_valid && $stable(
    qmgr_irq_event
  ));

  // ===========================================================================
  // Writeback order
  // ===========================================================================

  a_writeback_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done_ok);

  a_head_behind_handout :
  assert property (@(posedge clk) disable iff (!rst_n) commit_in_range);

  a_borrowed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) borrowed <= CHUNK_W'(SHARED));

  // ===========================================================================
  // Descriptor responses
  // ===========================================================================
  // Every response answers a request of its context that has no answer yet.

  localparam int CTX_COUNT = 1 << XL_CTX_W;

  logic [5:0] outstanding_q  [CTX_COUNT];
  logic       request_accept;

  assign request_accept = dmarx_qmgr_desc_req_valid && qmgr_dmarx_desc_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX_COUNT; c++) outstanding_q[c] <= '0;
    end else begin
      for (int c = 0; c < CTX_COUNT; c++) begin
        outstanding_q[c] <= outstanding_q[c]
          + 6'(request_accept && dmarx_qmgr_desc_req.ctx == XL_CTX_W'(c))
          - 6'(qmgr_dmarx_desc_rsp_valid && qmgr_dmarx_desc_rsp.ctx == XL_CTX_W'(c));
      end
    end
  end

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_dmarx_desc_rsp_valid |-> outstanding_q[qmgr_dmarx_desc_rsp.ctx] != '0);

  // ===========================================================================
  // Quiesce point
  // ===========================================================================

  a_no_wb_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_wb_valid && tlptx_qmgr_wb_ready
    |-> !cfg_func_ctrl.quiesced[qmgr_tlptx_wb.func]);

  a_no_rd_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_rd_valid && tlptx_qmgr_rd_ready
    |-> !cfg_func_ctrl.quiesced[qmgr_tlptx_rd.func]);

  // ===========================================================================
  // Bus Master Enable
  // ===========================================================================
  // A tag request needs Bus Master Enable two cycles earlier, and a read or
  // writeback newly presented to egress three cycles earlier. A request
  // presented before the clear stays until egress takes it.

  logic [2**FUNC_W-1:0] bus_master_q[3];
  logic                 wb_held_q;
  logic                 rd_held_q;
  logic [          1:0] history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < 3; d++) bus_master_q[d] <= '0;
      wb_held_q <= 1'b0;
      rd_held_q <= 1'b0;
      history_q <= '0;
    end else begin
      bus_master_q[0] <= (2 ** FUNC_W)'(cfg_func_ctrl.bus_master);
      bus_master_q[1] <= bus_master_q[0];
      bus_master_q[2] <= bus_master_q[1];
      wb_held_q       <= qmgr_tlptx_wb_valid && !tlptx_qmgr_wb_ready;
      rd_held_q       <= qmgr_tlptx_rd_valid && !tlptx_qmgr_rd_ready;
      if (history_q != 2'd3) history_q <= history_q + 2'd1;
    end
  end

  a_alloc_bus_master :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_cpl_alloc_valid && history_q >= 2'd2 |-> bus_master_q[1][qmgr_cpl_alloc.func]);

  a_wb_bus_master :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_wb_valid && !wb_held_q && history_q == 2'd3
    |-> bus_master_q[2][qmgr_tlptx_wb.func]);

  a_rd_bus_master :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_tlptx_rd_valid && !rd_held_q && history_q == 2'd3
    |-> bus_master_q[2][qmgr_tlptx_rd.func]);

  // ===========================================================================
  // Reset acknowledge
  // ===========================================================================

  logic [ NUM_FUNC-1:0] reset_held_q;
  logic [2**FUNC_W-1:0] reset_ack_padded;

  assign reset_ack_padded = (2 ** FUNC_W)'(qmgr_cfg_reset_ack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_held_q <= '0;
    else reset_held_q <= qmgr_cfg_reset_ack & cfg_func_ctrl.reset_req;
  end

  a_reset_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reset_held_q & cfg_func_ctrl.reset_req & ~qmgr_cfg_reset_ack) == '0);

  a_reset_ack_no_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    qmgr_stats_count_valid |-> !reset_ack_padded[qmgr_stats_count_func]);

  // ===========================================================================
  // Register reads and internal queues
  // ===========================================================================

  logic       read_pending_q;
  logic [4:0] read_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_age_q     <= '0;
    end else begin
      if (mmio_reg_req_valid && !mmio_reg_req.write) begin
        read_pending_q <= 1'b1;
        read_age_q     <= '0;
      end else if (reg_mmio_rsp_valid) begin
        read_pending_q <= 1'b0;
      end else if (read_pending_q) begin
        read_age_q <= read_age_q + 1'b1;
      end
    end
  end

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pending_q |-> read_age_q < 5'(REG_READ_MAX_CYCLES));

  a_response_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) reg_mmio_rsp_valid |-> read_pending_q);

  a_irq_room :
  assert property (@(posedge clk) disable iff (!rst_n) irq_push_valid |-> irq_push_ready);

  a_tx_room :
  assert property (@(posedge clk) disable iff (!rst_n) tx_push_valid |-> tx_push_ready);

endmodule

bind hep_queue_mgr hep_queue_mgr_checker #(
  .SHARED(SHARED)
) u_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .cfg_func_ctrl            (cfg_func_ctrl),
  .qmgr_cfg_reset_ack       (qmgr_cfg_reset_ack),
  .qmgr_tlptx_wb_valid      (qmgr_tlptx_wb_valid),
  .qmgr_tlptx_wb            (qmgr_tlptx_wb),
  .tlptx_qmgr_wb_ready      (tlptx_qmgr_wb_ready),
  .qmgr_tlptx_wb_data_valid (qmgr_tlptx_wb_data_valid),
  .qmgr_tlptx_wb_data       (qmgr_tlptx_wb_data),
  .tlptx_qmgr_wb_data_ready (tlptx_qmgr_wb_data_ready),
  .qmgr_tlptx_rd_valid      (qmgr_tlptx_rd_valid),
  .qmgr_tlptx_rd            (qmgr_tlptx_rd),
  .tlptx_qmgr_rd_ready      (tlptx_qmgr_rd_ready),
  .qmgr_cpl_alloc_valid     (qmgr_cpl_alloc_valid),
  .qmgr_cpl_alloc           (qmgr_cpl_alloc),
  .cpl_qmgr_alloc_ready     (cpl_qmgr_alloc_ready),
  .qmgr_xlate_req_valid     (qmgr_xlate_req_valid),
  .qmgr_xlate_req           (qmgr_xlate_req),
  .xlate_qmgr_req_ready     (xlate_qmgr_req_ready),
  .dmarx_qmgr_desc_req_valid(dmarx_qmgr_desc_req_valid),
  .dmarx_qmgr_desc_req      (dmarx_qmgr_desc_req),
  .qmgr_dmarx_desc_req_ready(qmgr_dmarx_desc_req_ready),
  .qmgr_dmarx_desc_rsp_valid(qmgr_dmarx_desc_rsp_valid),
  .qmgr_dmarx_desc_rsp      (qmgr_dmarx_desc_rsp),
  .qmgr_dmatx_desc_valid    (qmgr_dmatx_desc_valid),
  .qmgr_dmatx_desc          (qmgr_dmatx_desc),
  .dmatx_qmgr_desc_ready    (dmatx_qmgr_desc_ready),
  .qmgr_irq_event_valid     (qmgr_irq_event_valid),
  .qmgr_irq_event           (qmgr_irq_event),
  .irq_qmgr_event_ready     (irq_qmgr_event_ready),
  .qmgr_stats_count_valid   (qmgr_stats_count_valid),
  .qmgr_stats_count_func    (qmgr_stats_count.func),
  .mmio_reg_req             (mmio_reg_req),
  .mmio_reg_req_valid       (mmio_reg_req_valid),
  .reg_mmio_rsp_valid       (reg_mmio_rsp_valid),
  .commit_done_ok           (commit_done_ok),
  .commit_in_range          (commit_in_range),
  .borrowed                 (borrowed),
  .irq_push_valid           (irq_push_valid),
  .irq_push_ready           (irq_push_ready),
  .tx_push_valid            (tx_push_valid),
  .tx_push_ready            (tx_push_ready)
);
