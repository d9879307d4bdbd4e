// =============================================================================
// hep_dma_tx_checker.sv : assertions bound to hep_dma_tx
// =============================================================================

`ifndef SYNTHESIS

module hep_dma_tx_checker
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input func_ctrl_t                    cfg_func_ctrl,
  input logic           [NUM_FUNC-1:0] dmatx_cfg_quiesce_ack,
  input logic                          dmatx_tlptx_req_valid,
  input egress_req_t                   dmatx_tlptx_req,
  input logic                          tlptx_dmatx_req_ready,
  input logic                          dmatx_tlptx_data_valid,
  input logic                          dmatx_cpl_alloc_valid,
  input tag_alloc_req_t                dmatx_cpl_alloc,
  input logic                          cpl_dmatx_alloc_ready,
  input logic                          dmatx_cpl_rd_valid,
  input logic                          cpl_dmatx_rd_data_valid,
  input logic                          dmatx_xlate_req_valid,
  input xlate_req_t                    dmatx_xlate_req,
  input logic                          xlate_dmatx_req_ready,
  input logic                          xlate_dmatx_rsp_valid,
  input logic           [XL_CTX_W-1:0] xlate_dmatx_rsp_pin,
  input logic                          xlate_dmatx_rsp_ok,
  input logic                          dmatx_xlate_release_valid,
  input logic           [XL_CTX_W-1:0] dmatx_xlate_release_pin,
  input logic                          dmatx_qmgr_done_valid,
  input desc_done_t                    dmatx_qmgr_done,
  input logic                          qmgr_dmatx_done_ready,
  input logic                          dmatx_port0_valid,
  input axis_beat_t                    dmatx_port0_beat,
  input logic                          port0_dmatx_ready,
  input logic                          dmatx_port1_valid,
  input axis_beat_t                    dmatx_port1_beat,
  input logic                          port1_dmatx_ready,
  input logic                          dmatx_stats_count_valid,
  input count_event_t                  dmatx_stats_count,
  input logic                          stats_dmatx_count_ready,
  input logic                          mmio_reg_req_valid,
  input reg_req_t                      mmio_reg_req,
  input logic                          reg_mmio_rsp_valid,
  input logic                          alloc_grant,
  input logic                          issue_push_ready,
  input logic                          finish_push,
  input logic                          finish_push_ready,
  input logic                          move_done_room,
  input logic                          move_done_valid,
  input logic           [         8:0] share_lines_used,
  input logic           [         6:0] share_tags_used
);

  // Requests hold until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_tlptx_req_valid && !tlptx_dmatx_req_ready |=>
      dmatx_tlptx_req_valid && $stable(
    dmatx_tlptx_req
  ));

  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_cpl_alloc_valid && !cpl_dmatx_alloc_ready |=>
      dmatx_cpl_alloc_valid && $stable(
    dmatx_cpl_alloc
  ));

  a_xlate_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_xlate_req_valid && !xlate_dmatx_req_ready |=>
      dmatx_xlate_req_valid && $stable(
    dmatx_xlate_req
  ));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_qmgr_done_valid && !qmgr_dmatx_done_ready |=>
      dmatx_qmgr_done_valid && $stable(
    dmatx_qmgr_done
  ));

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_stats_count_valid && !stats_dmatx_count_ready |=>
      dmatx_stats_count_valid && $stable(
    dmatx_stats_count
  ));

  a_port0_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_port0_valid && !port0_dmatx_ready |=>
      dmatx_port0_valid && $stable(
    dmatx_port0_beat
  ));

  a_port1_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_port1_valid && !port1_dmatx_ready |=>
      dmatx_port1_valid && $stable(
    dmatx_port1_beat
  ));

  // A frame once started continues without a gap
  a_port0_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_port0_valid && port0_dmatx_ready && !dmatx_port0_beat.last |=> dmatx_port0_valid);

  a_port1_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_port1_valid && port1_dmatx_ready && !dmatx_port1_beat.last |=> dmatx_port1_valid);

  // Reads only, within MRRS and one 4 KB page, taking their lines at grant
  a_no_payload :
  assert property (@(posedge clk) disable iff (!rst_n) !dmatx_tlptx_data_valid);

  a_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_tlptx_req_valid |-> dmatx_tlptx_req.kind == EG_MEM_RD);

  a_read_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_tlptx_req_valid |->
      dmatx_tlptx_req.byte_count != '0 &&
      dmatx_tlptx_req.byte_count <= BYTE_COUNT_W'(MRRS_BYTES_MAX) &&
      (13'(dmatx_tlptx_req.addr[11:0]) + dmatx_tlptx_req.byte_count <= 13'(PAGE_BYTES)));

  a_alloc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_cpl_alloc_valid |->
      !dmatx_cpl_alloc.reserved && dmatx_cpl_alloc.lines != '0 &&
      dmatx_cpl_alloc.lines <= READ_LINES_W'(READ_LINES_MAX));

  // Nothing of a function is issued after its quiesce point
  a_quiesced_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_tlptx_req_valid && tlptx_dmatx_req_ready |->
      !cfg_func_ctrl.quiesced[dmatx_tlptx_req.func]);

  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) (dmatx_cfg_quiesce_ack & ~$past(
    cfg_func_ctrl.quiesce_req
  )) == '0);

  // Line data follows each line read by two cycles
  a_line_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 cpl_dmatx_rd_data_valid == $past(
    dmatx_cpl_rd_valid, 2
  ));

  // Queues sized by credit never refuse
  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_grant |-> issue_push_ready);

  a_move_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) move_done_valid |-> move_done_room);

  // Reads in flight stay within the TX share of the completion buffer
  a_share_lines :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(share_lines_used) <= CPL_TX_LINES);

  a_share_tags :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(share_tags_used) <= CPL_TX_TAGS);

  a_finish_room :
  assert property (@(posedge clk) disable iff (!rst_n) finish_push |-> finish_push_ready);

  // Pin numbers in use, from the pinning lookup until it fails or its pin is
  // released
  logic [(1 << XL_CTX_W)-1:0] pin_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_used_q <= '0;
    end else begin
      if (xlate_dmatx_rsp_valid && !xlate_dmatx_rsp_ok) begin
        pin_used_q[xlate_dmatx_rsp_pin] <= 1'b0;
      end
      if (dmatx_xlate_release_valid) begin
        pin_used_q[dmatx_xlate_release_pin] <= 1'b0;
      end
      if (dmatx_xlate_req_valid && xlate_dmatx_req_ready && dmatx_xlate_req.pin) begin
        pin_used_q[dmatx_xlate_req.ctx] <= 1'b1;
      end
    end
  end

  // A pinning lookup takes a free number, and a release names one in use
  a_pin_number_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_xlate_req_valid && xlate_dmatx_req_ready && dmatx_xlate_req.pin |->
      !pin_used_q[dmatx_xlate_req.ctx]);

  a_release_number_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmatx_xlate_release_valid |-> pin_used_q[dmatx_xlate_release_pin]);

  // One read response for each register read, two cycles after it
  a_reg_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_reg_req_valid && !mmio_reg_req.write |=> ##1 reg_mmio_rsp_valid);

  a_reg_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) reg_mmio_rsp_valid |-> $past(
    mmio_reg_req_valid && !mmio_reg_req.write, 2
  ));

endmodule

bind hep_dma_tx hep_dma_tx_checker u_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .cfg_func_ctrl            (cfg_func_ctrl),
  .dmatx_cfg_quiesce_ack    (dmatx_cfg_quiesce_ack),
  .dmatx_tlptx_req_valid    (dmatx_tlptx_req_valid),
  .dmatx_tlptx_req          (dmatx_tlptx_req),
  .tlptx_dmatx_req_ready    (tlptx_dmatx_req_ready),
  .dmatx_tlptx_data_valid   (dmatx_tlptx_data_valid),
  .dmatx_cpl_alloc_valid    (dmatx_cpl_alloc_valid),
  .dmatx_cpl_alloc          (dmatx_cpl_alloc),
  .cpl_dmatx_alloc_ready    (cpl_dmatx_alloc_ready),
  .dmatx_cpl_rd_valid       (dmatx_cpl_rd_valid),
  .cpl_dmatx_rd_data_valid  (cpl_dmatx_rd_data_valid),
  .dmatx_xlate_req_valid    (dmatx_xlate_req_valid),
  .dmatx_xlate_req          (dmatx_xlate_req),
  .xlate_dmatx_req_ready    (xlate_dmatx_req_ready),
  .xlate_dmatx_rsp_valid    (xlate_dmatx_rsp_valid),
  .xlate_dmatx_rsp_pin      (xlate_dmatx_rsp.ctx),
  .xlate_dmatx_rsp_ok       (xlate_dmatx_rsp.status == XL_OK),
  .dmatx_xlate_release_valid(dmatx_xlate_release_valid),
  .dmatx_xlate_release_pin  (dmatx_xlate_release.ctx),
  .dmatx_qmgr_done_valid    (dmatx_qmgr_done_valid),
  .dmatx_qmgr_done          (dmatx_qmgr_done),
  .qmgr_dmatx_done_ready    (qmgr_dmatx_done_ready),
  .dmatx_port0_valid        (dmatx_port0_valid),
  .dmatx_port0_beat         (dmatx_port0_beat),
  .port0_dmatx_ready        (port0_dmatx_ready),
  .dmatx_port1_valid        (dmatx_port1_valid),
  .dmatx_port1_beat         (dmatx_port1_beat),
  .port1_dmatx_ready        (port1_dmatx_ready),
  .dmatx_stats_count_valid  (dmatx_stats_count_valid),
  .dmatx_stats_count        (dmatx_stats_count),
  .stats_dmatx_count_ready  (stats_dmatx_count_ready),
  .mmio_reg_req_valid       (mmio_reg_req_valid),
  .mmio_reg_req             (mmio_reg_req),
  .reg_mmio_rsp_valid       (reg_mmio_rsp_valid),
  .alloc_grant              (alloc_grant),
  .issue_push_ready         (issue_push_ready),
  .finish_push              (finish_push),
  .finish_push_ready        (finish_push_ready),
  .move_done_room           (u_move.done_push_ready),
  .move_done_valid          (u_move.done_valid),
  .share_lines_used         (u_read.lines_used_q),
  .share_tags_used          (u_read.tags_used_q)
);

`endif
