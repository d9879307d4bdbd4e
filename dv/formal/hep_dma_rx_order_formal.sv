// =============================================================================
// hep_dma_rx_order_formal.sv : formal harness of hep_dma_rx write order
// =============================================================================

module hep_dma_rx_order_formal
  import hep_pkg::*;
  import hep_dma_rx_pkg::*;
#(
  parameter  int unsigned CONTEXTS     = 2,
  parameter  int unsigned ISSUE_DEPTH  = 2,
  parameter  int unsigned FINISH_DEPTH = 2,
  localparam int unsigned CTX_W        = $clog2(CONTEXTS)
) (
  input logic                   clk,
  input func_ctrl_t             cfg_func_ctrl,
  input logic                   tlptx_dmarx_req_ready,
  input logic                   tlptx_dmarx_data_ready,
  input logic                   xlate_dmarx_req_ready,
  input logic                   xlate_dmarx_rsp_valid,
  input xlate_rsp_t             xlate_dmarx_rsp,
  input logic                   qmgr_dmarx_desc_req_ready,
  input logic                   qmgr_dmarx_desc_rsp_valid,
  input desc_rsp_t              qmgr_dmarx_desc_rsp,
  input logic                   qmgr_dmarx_done_ready,
  input logic                   port0_dmarx_frame_valid,
  input rx_frame_t              port0_dmarx_frame,
  input logic                   port0_dmarx_rd_ready,
  input logic [PKT_BLOCK_W-1:0] port0_dmarx_rd_next_block,
  input logic                   port1_dmarx_frame_valid,
  input rx_frame_t              port1_dmarx_frame,
  input logic                   port1_dmarx_rd_ready,
  input logic [PKT_BLOCK_W-1:0] port1_dmarx_rd_next_block,
  input logic                   stats_dmarx_count_ready,
  input reg_req_t               mmio_reg_req,
  input logic                   mmio_reg_req_valid
);

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // Uninitialized and never written, so it holds one arbitrary context
  logic [CTX_W-1:0] watch_ctx;

  always_ff @(posedge clk) watch_ctx <= watch_ctx;

  // ===========================================================================
  // Packet buffer reads
  // ===========================================================================
  // A port answers each buffer read two cycles after it is issued.

  logic [1:0] port0_read_q;
  logic [1:0] port1_read_q;
  logic       port0_rd_valid;
  logic       port1_rd_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port0_read_q <= '0;
      port1_read_q <= '0;
    end else begin
      port0_read_q <= {port0_read_q[0], port0_rd_valid};
      port1_read_q <= {port1_read_q[0], port1_rd_valid};
    end
  end

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic         tlptx_req_valid;
  logic         tlptx_data_valid;
  egress_data_t tlptx_data;

  /* verilator lint_off PINCONNECTEMPTY */
  hep_dma_rx #(
    .CONTEXTS    (CONTEXTS),
    .ISSUE_DEPTH (ISSUE_DEPTH),
    .FINISH_DEPTH(FINISH_DEPTH)
  ) dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cfg_func_ctrl            (cfg_func_ctrl),
    .dmarx_cfg_quiesce_ack    (),
    .dmarx_cfg_reset_ack      (),
    .dmarx_tlptx_req_valid    (tlptx_req_valid),
    .dmarx_tlptx_req          (),
    .tlptx_dmarx_req_ready    (tlptx_dmarx_req_ready),
    .dmarx_tlptx_data_valid   (tlptx_data_valid),
    .dmarx_tlptx_data         (tlptx_data),
    .tlptx_dmarx_data_ready   (tlptx_dmarx_data_ready),
    .dmarx_xlate_req_valid    (),
    .dmarx_xlate_req          (),
    .xlate_dmarx_req_ready    (xlate_dmarx_req_ready),
    .xlate_dmarx_rsp_valid    (xlate_dmarx_rsp_valid),
    .xlate_dmarx_rsp          (xlate_dmarx_rsp),
    .dmarx_xlate_release_valid(),
    .dmarx_xlate_release      (),
    .dmarx_qmgr_desc_req_valid(),
    .dmarx_qmgr_desc_req      (),
    .qmgr_dmarx_desc_req_ready(qmgr_dmarx_desc_req_ready),
    .qmgr_dmarx_desc_rsp_valid(qmgr_dmarx_desc_rsp_valid),
    .qmgr_dmarx_desc_rsp      (qmgr_dmarx_desc_rsp),
    .dmarx_qmgr_done_valid    (),
    .dmarx_qmgr_done          (),
    .qmgr_dmarx_done_ready    (qmgr_dmarx_done_ready),
    .port0_dmarx_frame_valid  (port0_dmarx_frame_valid),
    .port0_dmarx_frame        (port0_dmarx_frame),
    .dmarx_port0_frame_ready  (),
    .dmarx_port0_rd_valid     (port0_rd_valid),
    .dmarx_port0_rd_addr      (),
    .port0_dmarx_rd_ready     (port0_dmarx_rd_ready),
    .port0_dmarx_rd_data_valid(port0_read_q[1]),
    .port0_dmarx_rd_data      ('0),
    .port0_dmarx_rd_next_block(port0_dmarx_rd_next_block),
    .dmarx_port0_release_valid(),
    .dmarx_port0_release_block(),
    .port1_dmarx_frame_valid  (port1_dmarx_frame_valid),
    .port1_dmarx_frame        (port1_dmarx_frame),
    .dmarx_port1_frame_ready  (),
    .dmarx_port_func_ready    (),
    .dmarx_port1_rd_valid     (port1_rd_valid),
    .dmarx_port1_rd_addr      (),
    .port1_dmarx_rd_ready     (port1_dmarx_rd_ready),
    .port1_dmarx_rd_data_valid(port1_read_q[1]),
    .port1_dmarx_rd_data      ('0),
    .port1_dmarx_rd_next_block(port1_dmarx_rd_next_block),
    .dmarx_port1_release_valid(),
    .dmarx_port1_release_block(),
    .dmarx_stats_count_valid  (),
    .dmarx_stats_count        (),
    .stats_dmarx_count_ready  (stats_dmarx_count_ready),
    .mmio_reg_req             (mmio_reg_req),
    .mmio_reg_req_valid       (mmio_reg_req_valid),
    .reg_mmio_rsp_valid       (),
    .reg_mmio_rsp             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hep_dma_rx_order_props #(
    .CONTEXTS (CONTEXTS),
    .IN_FLIGHT(CONTEXTS * CTX_TLPS_MAX),
    .WATCH_ALL(1'b0)
  ) u_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .pick_valid    (dut.sched_pick),
    .pick_ctx      (dut.sched_grant_ctx),
    .request_accept(tlptx_req_valid && tlptx_dmarx_req_ready),
    .request_ctx   (dut.issue_head_ctx),
    .data_accept   (tlptx_data_valid && tlptx_dmarx_data_ready),
    .data_last     (tlptx_data.last),
    .finish_valid  (dut.finish_from_ctx),
    .finish_ctx    (dut.finish_grant_ctx),
    .watch_ctx_i   (watch_ctx)
  );

  // ===========================================================================
  // Reach
  // ===========================================================================
  // The watched context ends a frame after writing it. Checked in cover mode.

  always @(posedge clk) begin
    if (rst_n) begin
      cover (dut.finish_from_ctx && dut.finish_grant_ctx == watch_ctx
             && dut.progress_q[watch_ctx].written != '0);
    end
  end

endmodule
