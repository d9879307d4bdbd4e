// =============================================================================
// hep_top.sv : Hobart-EP endpoint top level
// =============================================================================

module hep_top
  import hep_pkg::*;
#(
    parameter bit ACL_EN = 1,
    parameter bit PAGE_1G_EN = 1,
    parameter logic [15:0] VENDOR_ID = VENDOR_ID_DEFAULT,
    parameter logic [15:0] PF_DEVICE_ID = PF_DEVICE_ID_DEFAULT,
    parameter logic [15:0] VF_DEVICE_ID = VF_DEVICE_ID_DEFAULT
) (
    input  logic clk,
    input  logic rst_n,
    input  logic [DATA_W-1:0] pcie_rx_data,
    input  logic pcie_rx_sop,
    input  logic pcie_rx_eop,
    input  logic [DW_INDEX_W-1:0] pcie_rx_eop_dw,
    input  logic pcie_rx_valid,
    output logic pcie_rx_ready,
    output logic pcie_np_credit_return,
    output logic [DATA_W-1:0] pcie_tx_data,
    output logic pcie_tx_sop,
    output logic pcie_tx_eop,
    output logic [DW_INDEX_W-1:0] pcie_tx_eop_dw,
    output logic pcie_tx_valid,
    input  logic pcie_tx_ready,
    input  logic [DATA_W-1:0] mac0_rx_tdata,
    input  logic [BEAT_BYTES-1:0] mac0_rx_tkeep,
    input  logic mac0_rx_tvalid,
    input  logic mac0_rx_tlast,
    input  logic [MAC_RX_USER_W-1:0] mac0_rx_tuser,
    output logic [DATA_W-1:0] mac0_tx_tdata,
    output logic [BEAT_BYTES-1:0] mac0_tx_tkeep,
    output logic mac0_tx_tvalid,
    output logic mac0_tx_tlast,
    output logic mac0_tx_tuser,
    input  logic mac0_tx_tready,
    input  logic [DATA_W-1:0] mac1_rx_tdata,
    input  logic [BEAT_BYTES-1:0] mac1_rx_tkeep,
    input  logic mac1_rx_tvalid,
    input  logic mac1_rx_tlast,
    input  logic [MAC_RX_USER_W-1:0] mac1_rx_tuser,
    output logic [DATA_W-1:0] mac1_tx_tdata,
    output logic [BEAT_BYTES-1:0] mac1_tx_tkeep,
    output logic mac1_tx_tvalid,
    output logic mac1_tx_tlast,
    output logic mac1_tx_tuser,
    input  logic mac1_tx_tready,
    input  logic [HDR_CREDIT_W-1:0] pcie_tx_ph_limit,
    input  logic [DATA_CREDIT_W-1:0] pcie_tx_pd_limit,
    input  logic [HDR_CREDIT_W-1:0] pcie_tx_nph_limit,
    input  logic [DATA_CREDIT_W-1:0] pcie_tx_npd_limit,
    input  logic [HDR_CREDIT_W-1:0] pcie_tx_cplh_limit,
    input  logic [DATA_CREDIT_W-1:0] pcie_tx_cpld_limit,
    input  logic [5:0] pcie_tx_credit_infinite,
    input  logic pcie_link_up,
    input  logic pcie_hot_reset
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_sync_n;

  // pcie_rx_ready is low exactly in reset
  hep_reset_sync u_reset_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n_o(rst_sync_n),
      .rst_ready_o (pcie_rx_ready)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic tlprx_cfg_req_valid;
  cfg_req_t tlprx_cfg_req;
  logic tlprx_mmio_req_valid;
  mem_req_t tlprx_mmio_req;
  logic tlprx_cpl_valid;
  tlp_beat_t tlprx_cpl_beat;
  cpl_hdr_t tlprx_cpl_hdr;
  bar_map_t cfg_tlprx_bar_map;
  logic cfg_tlprx_np_done;
  logic mmio_tlprx_np_done;
  logic tlprx_cfg_err_valid;
  err_event_t tlprx_cfg_err;
  logic cpl_cfg_err_valid;
  err_event_t cpl_cfg_err;
  logic cpl_cfg_abort_valid;
  logic cpl_cfg_abort_target;
  logic [FUNC_W-1:0] cpl_cfg_abort_func;
  logic [NUM_FUNC-1:0] cpl_cfg_outstanding;
  func_ctrl_t cfg_func_ctrl;
  logic [NUM_FUNC-1:0] unit_cfg_quiesce_ack [NUM_ACK_UNITS];
  logic [NUM_FUNC-1:0] unit_cfg_reset_ack [NUM_ACK_UNITS];
  logic src_tlptx_req_valid [NUM_EGRESS_SRC];
  egress_req_t src_tlptx_req [NUM_EGRESS_SRC];
  logic tlptx_src_req_ready [NUM_EGRESS_SRC];
  // Read notices of egress, not yet taken by the completion tracker
  logic src_tlptx_data_valid [NUM_EGRESS_SRC];
  egress_data_t src_tlptx_data [NUM_EGRESS_SRC];
  logic tlptx_src_data_ready [NUM_EGRESS_SRC];
  logic tlptx_cpl_sent_valid;
  logic [TAG_W-1:0] tlptx_cpl_sent_tag;
  logic tlptx_cpl_drop_valid;
  logic [TAG_W-1:0] tlptx_cpl_drop_tag;
  logic client_cpl_alloc_valid [NUM_CPL_CLIENTS];
  tag_alloc_req_t client_cpl_alloc [NUM_CPL_CLIENTS];
  logic cpl_client_alloc_ready [NUM_CPL_CLIENTS];
  logic [TAG_W-1:0] cpl_client_alloc_tag [NUM_CPL_CLIENTS];
  logic cpl_client_done_valid [NUM_CPL_CLIENTS];
  read_done_t cpl_client_done [NUM_CPL_CLIENTS];
  logic client_cpl_rd_valid [NUM_CPL_CLIENTS];
  cpl_rd_req_t client_cpl_rd [NUM_CPL_CLIENTS];
  logic cpl_client_rd_data_valid [NUM_CPL_CLIENTS];
  logic [DATA_W-1:0] cpl_client_rd_data [NUM_CPL_CLIENTS];
  logic client_cpl_release_valid [NUM_CPL_CLIENTS];
  logic [TAG_W-1:0] client_cpl_release_tag [NUM_CPL_CLIENTS];
  logic client_xlate_req_valid [NUM_XL_CLIENTS];
  xlate_req_t client_xlate_req [NUM_XL_CLIENTS];
  logic xlate_client_req_ready [NUM_XL_CLIENTS];
  logic xlate_client_rsp_valid [NUM_XL_CLIENTS];
  xlate_rsp_t xlate_client_rsp [NUM_XL_CLIENTS];
  logic client_xlate_release_valid [NUM_XL_CLIENTS];
  pin_release_t client_xlate_release [NUM_XL_CLIENTS];
  logic xlate_irq_fault_valid;
  fault_rec_t xlate_irq_fault;
  logic irq_xlate_fault_ready;
  logic dmarx_qmgr_desc_req_valid;
  desc_req_t dmarx_qmgr_desc_req;
  logic qmgr_dmarx_desc_req_ready;
  logic qmgr_dmarx_desc_rsp_valid;
  desc_rsp_t qmgr_dmarx_desc_rsp;
  logic dmarx_qmgr_done_valid;
  desc_done_t dmarx_qmgr_done;
  logic qmgr_dmarx_done_ready;
  logic qmgr_dmatx_desc_valid;
  tx_desc_t qmgr_dmatx_desc;
  logic dmatx_qmgr_desc_ready;
  logic [NUM_FUNC-1:0] dmatx_qmgr_func_hold;
  logic dmatx_qmgr_done_valid;
  desc_done_t dmatx_qmgr_done;
  logic qmgr_dmatx_done_ready;
  logic qmgr_irq_event_valid;
  irq_event_t qmgr_irq_event;
  logic irq_qmgr_event_ready;
  logic mmio_irq_event_valid;
  irq_event_t mmio_irq_event;
  logic irq_mmio_event_ready;
  logic port0_parser0_beat_valid;
  axis_beat_t port0_parser0_beat;
  logic port0_parser0_sof;
  logic parser0_cls_key_valid;
  key_rec_t parser0_cls_key;
  logic cls_port0_verdict_valid;
  verdict_t cls_port0_verdict;
  logic port0_dmarx_frame_valid;
  rx_frame_t port0_dmarx_frame;
  logic dmarx_port0_frame_ready;
  logic dmarx_port0_rd_valid;
  pkt_addr_t dmarx_port0_rd_addr;
  logic port0_dmarx_rd_ready;
  logic [NUM_FUNC-1:0] dmarx_port_func_ready;
  logic port0_dmarx_rd_data_valid;
  logic [DATA_W-1:0] port0_dmarx_rd_data;
  logic [PKT_BLOCK_W-1:0] port0_dmarx_rd_next_block;
  logic dmarx_port0_release_valid;
  logic [PKT_BLOCK_W-1:0] dmarx_port0_release_block;
  logic dmatx_port0_valid;
  axis_beat_t dmatx_port0_beat;
  logic port0_dmatx_ready;
  logic port1_parser1_beat_valid;
  axis_beat_t port1_parser1_beat;
  logic port1_parser1_sof;
  logic parser1_cls_key_valid;
  key_rec_t parser1_cls_key;
  logic cls_port1_verdict_valid;
  verdict_t cls_port1_verdict;
  logic port1_dmarx_frame_valid;
  rx_frame_t port1_dmarx_frame;
  logic dmarx_port1_frame_ready;
  logic dmarx_port1_rd_valid;
  pkt_addr_t dmarx_port1_rd_addr;
  logic port1_dmarx_rd_ready;
  logic port1_dmarx_rd_data_valid;
  logic [DATA_W-1:0] port1_dmarx_rd_data;
  logic [PKT_BLOCK_W-1:0] port1_dmarx_rd_next_block;
  logic dmarx_port1_release_valid;
  logic [PKT_BLOCK_W-1:0] dmarx_port1_release_block;
  logic dmatx_port1_valid;
  axis_beat_t dmatx_port1_beat;
  logic port1_dmatx_ready;
  logic port0_port1_fwd_valid;
  axis_beat_t port0_port1_fwd_beat;
  logic port1_port0_fwd_ready;
  logic port1_port0_fwd_valid;
  axis_beat_t port1_port0_fwd_beat;
  logic port0_port1_fwd_ready;
  logic cls_flow_lookup_valid;
  flow_key_t cls_flow_lookup_key;
  logic flow_cls_lookup_ready;
  logic flow_cls_rsp_valid;
  flow_rsp_t flow_cls_rsp;
  logic cls_acl_lookup_valid;
  flow_key_t cls_acl_lookup_key;
  logic acl_cls_rsp_valid;
  acl_rsp_t acl_cls_rsp;
  logic src_stats_count_valid [NUM_COUNT_SRC];
  count_batch_t src_stats_count [NUM_COUNT_SRC];
  logic stats_src_count_ready [NUM_COUNT_SRC];
  count_event_t port0_stats_count;
  count_event_t port1_stats_count;
  count_event_t dmarx_stats_count;
  count_event_t dmatx_stats_count;
  reg_req_t mmio_reg_req;
  logic mmio_reg_req_valid [NUM_REG_TARGETS];
  logic reg_mmio_rsp_valid [NUM_REG_TARGETS];
  reg_rsp_t reg_mmio_rsp [NUM_REG_TARGETS];

  tx_credit_limit_t pcie_tlptx_credit_limit;

  assign pcie_tlptx_credit_limit = '{
      ph      : pcie_tx_ph_limit,
      pd      : pcie_tx_pd_limit,
      nph     : pcie_tx_nph_limit,
      npd     : pcie_tx_npd_limit,
      cplh    : pcie_tx_cplh_limit,
      cpld    : pcie_tx_cpld_limit,
      ph_inf  : pcie_tx_credit_infinite[0],
      pd_inf  : pcie_tx_credit_infinite[1],
      nph_inf : pcie_tx_credit_infinite[2],
      npd_inf : pcie_tx_credit_infinite[3],
      cplh_inf: pcie_tx_credit_infinite[4],
      cpld_inf: pcie_tx_credit_infinite[5]
  };

  // Ports without payload: UR completions, error messages and reads
  assign src_tlptx_data_valid[EG_SRC_RX_CPL]     = 1'b0;
  assign src_tlptx_data[EG_SRC_RX_CPL]           = '0;
  assign src_tlptx_data_valid[EG_SRC_CFG_MSG]    = 1'b0;
  assign src_tlptx_data[EG_SRC_CFG_MSG]          = '0;
  assign src_tlptx_data_valid[EG_SRC_QMGR_RD]    = 1'b0;
  assign src_tlptx_data[EG_SRC_QMGR_RD]          = '0;
  assign src_tlptx_data_valid[EG_SRC_XLATE_WALK] = 1'b0;
  assign src_tlptx_data[EG_SRC_XLATE_WALK]       = '0;

  // Registers of hep_mmio itself are decoded inside it
  assign reg_mmio_rsp_valid[REG_TGT_MMIO] = 1'b0;
  assign reg_mmio_rsp[REG_TGT_MMIO]       = '0;

  // =========================================================================
  // tlp_rx
  // =========================================================================

  hep_tlp_rx u_tlp_rx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pcie_rx_data(pcie_rx_data),
      .pcie_rx_sop(pcie_rx_sop),
      .pcie_rx_eop(pcie_rx_eop),
      .pcie_rx_eop_dw(pcie_rx_eop_dw),
      .pcie_rx_valid(pcie_rx_valid),
      .pcie_np_credit_return(pcie_np_credit_return),
      .tlprx_cfg_req_valid(tlprx_cfg_req_valid),
      .tlprx_cfg_req(tlprx_cfg_req),
      .tlprx_mmio_req_valid(tlprx_mmio_req_valid),
      .tlprx_mmio_req(tlprx_mmio_req),
      .tlprx_cpl_valid(tlprx_cpl_valid),
      .tlprx_cpl_beat(tlprx_cpl_beat),
      .tlprx_cpl_hdr(tlprx_cpl_hdr),
      .cfg_tlprx_bar_map(cfg_tlprx_bar_map),
      .cfg_tlprx_np_done(cfg_tlprx_np_done),
      .mmio_tlprx_np_done(mmio_tlprx_np_done),
      .tlprx_cfg_err_valid(tlprx_cfg_err_valid),
      .tlprx_cfg_err(tlprx_cfg_err),
      .cfg_func_ctrl(cfg_func_ctrl),
      .tlprx_tlptx_req_valid(src_tlptx_req_valid[EG_SRC_RX_CPL]),
      .tlprx_tlptx_req(src_tlptx_req[EG_SRC_RX_CPL]),
      .tlptx_tlprx_req_ready(tlptx_src_req_ready[EG_SRC_RX_CPL])
  );

  // =========================================================================
  // tlp_tx
  // =========================================================================

  hep_tlp_tx u_tlp_tx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pcie_tx_data(pcie_tx_data),
      .pcie_tx_sop(pcie_tx_sop),
      .pcie_tx_eop(pcie_tx_eop),
      .pcie_tx_eop_dw(pcie_tx_eop_dw),
      .pcie_tx_valid(pcie_tx_valid),
      .pcie_tx_ready(pcie_tx_ready),
      .pcie_tlptx_credit_limit(pcie_tlptx_credit_limit),
      .pcie_link_up(pcie_link_up),
      .cfg_func_ctrl(cfg_func_ctrl),
      .tlptx_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_TLP_TX]),
      .tlptx_cfg_reset_ack(unit_cfg_reset_ack[ACK_TLP_TX]),
      .src_tlptx_req_valid(src_tlptx_req_valid),
      .src_tlptx_req(src_tlptx_req),
      .tlptx_src_req_ready(tlptx_src_req_ready),
      .src_tlptx_data_valid(src_tlptx_data_valid),
      .src_tlptx_data(src_tlptx_data),
      .tlptx_src_data_ready(tlptx_src_data_ready),
      .tlptx_cpl_sent_valid(tlptx_cpl_sent_valid),
      .tlptx_cpl_sent_tag(tlptx_cpl_sent_tag),
      .tlptx_cpl_drop_valid(tlptx_cpl_drop_valid),
      .tlptx_cpl_drop_tag(tlptx_cpl_drop_tag)
  );

  // =========================================================================
  // cpl
  // =========================================================================

  hep_cpl_tracker u_cpl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .tlprx_cpl_valid(tlprx_cpl_valid),
      .tlprx_cpl_beat(tlprx_cpl_beat),
      .tlprx_cpl_hdr(tlprx_cpl_hdr),
      .cpl_cfg_err_valid(cpl_cfg_err_valid),
      .cpl_cfg_err(cpl_cfg_err),
      .cpl_cfg_abort_valid(cpl_cfg_abort_valid),
      .cpl_cfg_abort_target(cpl_cfg_abort_target),
      .cpl_cfg_abort_func(cpl_cfg_abort_func),
      .cpl_cfg_outstanding(cpl_cfg_outstanding),
      .cfg_func_ctrl(cfg_func_ctrl),
      .cpl_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_CPL]),
      .cpl_cfg_reset_ack(unit_cfg_reset_ack[ACK_CPL]),
      .client_cpl_alloc_valid(client_cpl_alloc_valid),
      .client_cpl_alloc(client_cpl_alloc),
      .cpl_client_alloc_ready(cpl_client_alloc_ready),
      .cpl_client_alloc_tag(cpl_client_alloc_tag),
      .cpl_client_done_valid(cpl_client_done_valid),
      .cpl_client_done(cpl_client_done),
      .client_cpl_rd_valid(client_cpl_rd_valid),
      .client_cpl_rd(client_cpl_rd),
      .cpl_client_rd_data_valid(cpl_client_rd_data_valid),
      .cpl_client_rd_data(cpl_client_rd_data),
      .client_cpl_release_valid(client_cpl_release_valid),
      .client_cpl_release_tag(client_cpl_release_tag),
      .tlptx_cpl_sent_valid(tlptx_cpl_sent_valid),
      .tlptx_cpl_sent_tag(tlptx_cpl_sent_tag),
      .tlptx_cpl_drop_valid(tlptx_cpl_drop_valid),
      .tlptx_cpl_drop_tag(tlptx_cpl_drop_tag),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_CPL]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_CPL]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_CPL])
  );

  // =========================================================================
  // cfg
  // =========================================================================

  hep_cfg_space #(
      .VENDOR_ID(VENDOR_ID),
      .PF_DEVICE_ID(PF_DEVICE_ID),
      .VF_DEVICE_ID(VF_DEVICE_ID)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pcie_link_up(pcie_link_up),
      .pcie_hot_reset(pcie_hot_reset),
      .tlprx_cfg_req_valid(tlprx_cfg_req_valid),
      .tlprx_cfg_req(tlprx_cfg_req),
      .cfg_tlprx_bar_map(cfg_tlprx_bar_map),
      .cfg_tlprx_np_done(cfg_tlprx_np_done),
      .tlprx_cfg_err_valid(tlprx_cfg_err_valid),
      .tlprx_cfg_err(tlprx_cfg_err),
      .cpl_cfg_err_valid(cpl_cfg_err_valid),
      .cpl_cfg_err(cpl_cfg_err),
      .cpl_cfg_abort_valid(cpl_cfg_abort_valid),
      .cpl_cfg_abort_target(cpl_cfg_abort_target),
      .cpl_cfg_abort_func(cpl_cfg_abort_func),
      .cpl_cfg_outstanding(cpl_cfg_outstanding),
      .cfg_func_ctrl(cfg_func_ctrl),
      .unit_cfg_quiesce_ack(unit_cfg_quiesce_ack),
      .unit_cfg_reset_ack(unit_cfg_reset_ack),
      .cfg_tlptx_cpl_valid(src_tlptx_req_valid[EG_SRC_CFG_CPL]),
      .cfg_tlptx_cpl(src_tlptx_req[EG_SRC_CFG_CPL]),
      .tlptx_cfg_cpl_ready(tlptx_src_req_ready[EG_SRC_CFG_CPL]),
      .cfg_tlptx_cpl_data_valid(src_tlptx_data_valid[EG_SRC_CFG_CPL]),
      .cfg_tlptx_cpl_data(src_tlptx_data[EG_SRC_CFG_CPL]),
      .tlptx_cfg_cpl_data_ready(tlptx_src_data_ready[EG_SRC_CFG_CPL]),
      .cfg_tlptx_msg_valid(src_tlptx_req_valid[EG_SRC_CFG_MSG]),
      .cfg_tlptx_msg(src_tlptx_req[EG_SRC_CFG_MSG]),
      .tlptx_cfg_msg_ready(tlptx_src_req_ready[EG_SRC_CFG_MSG])
  );

  // =========================================================================
  // mmio
  // =========================================================================

  hep_mmio #(
      .ACL_EN    (ACL_EN),
      .PAGE_1G_EN(PAGE_1G_EN)
  ) u_mmio (
      .clk(clk),
      .rst_n(rst_sync_n),
      .tlprx_mmio_req_valid(tlprx_mmio_req_valid),
      .tlprx_mmio_req(tlprx_mmio_req),
      .mmio_tlprx_np_done(mmio_tlprx_np_done),
      .cfg_func_ctrl(cfg_func_ctrl),
      .mmio_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_MMIO]),
      .mmio_cfg_reset_ack(unit_cfg_reset_ack[ACK_MMIO]),
      .mmio_tlptx_req_valid(src_tlptx_req_valid[EG_SRC_MMIO]),
      .mmio_tlptx_req(src_tlptx_req[EG_SRC_MMIO]),
      .tlptx_mmio_req_ready(tlptx_src_req_ready[EG_SRC_MMIO]),
      .mmio_tlptx_data_valid(src_tlptx_data_valid[EG_SRC_MMIO]),
      .mmio_tlptx_data(src_tlptx_data[EG_SRC_MMIO]),
      .tlptx_mmio_data_ready(tlptx_src_data_ready[EG_SRC_MMIO]),
      .mmio_irq_event_valid(mmio_irq_event_valid),
      .mmio_irq_event(mmio_irq_event),
      .irq_mmio_event_ready(irq_mmio_event_ready),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid),
      .reg_mmio_rsp(reg_mmio_rsp)
  );

  // =========================================================================
  // qmgr
  // =========================================================================

  hep_queue_mgr u_qmgr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .qmgr_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_QMGR]),
      .qmgr_cfg_reset_ack(unit_cfg_reset_ack[ACK_QMGR]),
      .qmgr_tlptx_wb_valid(src_tlptx_req_valid[EG_SRC_QMGR_WB]),
      .qmgr_tlptx_wb(src_tlptx_req[EG_SRC_QMGR_WB]),
      .tlptx_qmgr_wb_ready(tlptx_src_req_ready[EG_SRC_QMGR_WB]),
      .qmgr_tlptx_wb_data_valid(src_tlptx_data_valid[EG_SRC_QMGR_WB]),
      .qmgr_tlptx_wb_data(src_tlptx_data[EG_SRC_QMGR_WB]),
      .tlptx_qmgr_wb_data_ready(tlptx_src_data_ready[EG_SRC_QMGR_WB]),
      .qmgr_tlptx_rd_valid(src_tlptx_req_valid[EG_SRC_QMGR_RD]),
      .qmgr_tlptx_rd(src_tlptx_req[EG_SRC_QMGR_RD]),
      .tlptx_qmgr_rd_ready(tlptx_src_req_ready[EG_SRC_QMGR_RD]),
      .qmgr_cpl_alloc_valid(client_cpl_alloc_valid[CPL_CLIENT_QMGR]),
      .qmgr_cpl_alloc(client_cpl_alloc[CPL_CLIENT_QMGR]),
      .cpl_qmgr_alloc_ready(cpl_client_alloc_ready[CPL_CLIENT_QMGR]),
      .cpl_qmgr_alloc_tag(cpl_client_alloc_tag[CPL_CLIENT_QMGR]),
      .cpl_qmgr_done_valid(cpl_client_done_valid[CPL_CLIENT_QMGR]),
      .cpl_qmgr_done(cpl_client_done[CPL_CLIENT_QMGR]),
      .qmgr_cpl_rd_valid(client_cpl_rd_valid[CPL_CLIENT_QMGR]),
      .qmgr_cpl_rd(client_cpl_rd[CPL_CLIENT_QMGR]),
      .cpl_qmgr_rd_data_valid(cpl_client_rd_data_valid[CPL_CLIENT_QMGR]),
      .cpl_qmgr_rd_data(cpl_client_rd_data[CPL_CLIENT_QMGR]),
      .qmgr_cpl_release_valid(client_cpl_release_valid[CPL_CLIENT_QMGR]),
      .qmgr_cpl_release_tag(client_cpl_release_tag[CPL_CLIENT_QMGR]),
      .qmgr_xlate_req_valid(client_xlate_req_valid[XL_CLIENT_QMGR]),
      .qmgr_xlate_req(client_xlate_req[XL_CLIENT_QMGR]),
      .xlate_qmgr_req_ready(xlate_client_req_ready[XL_CLIENT_QMGR]),
      .xlate_qmgr_rsp_valid(xlate_client_rsp_valid[XL_CLIENT_QMGR]),
      .xlate_qmgr_rsp(xlate_client_rsp[XL_CLIENT_QMGR]),
      .qmgr_xlate_release_valid(client_xlate_release_valid[XL_CLIENT_QMGR]),
      .qmgr_xlate_release(client_xlate_release[XL_CLIENT_QMGR]),
      .dmarx_qmgr_desc_req_valid(dmarx_qmgr_desc_req_valid),
      .dmarx_qmgr_desc_req(dmarx_qmgr_desc_req),
      .qmgr_dmarx_desc_req_ready(qmgr_dmarx_desc_req_ready),
      .qmgr_dmarx_desc_rsp_valid(qmgr_dmarx_desc_rsp_valid),
      .qmgr_dmarx_desc_rsp(qmgr_dmarx_desc_rsp),
      .dmarx_qmgr_done_valid(dmarx_qmgr_done_valid),
      .dmarx_qmgr_done(dmarx_qmgr_done),
      .qmgr_dmarx_done_ready(qmgr_dmarx_done_ready),
      .qmgr_dmatx_desc_valid(qmgr_dmatx_desc_valid),
      .qmgr_dmatx_desc(qmgr_dmatx_desc),
      .dmatx_qmgr_desc_ready(dmatx_qmgr_desc_ready),
      .dmatx_qmgr_func_hold(dmatx_qmgr_func_hold),
      .dmatx_qmgr_done_valid(dmatx_qmgr_done_valid),
      .dmatx_qmgr_done(dmatx_qmgr_done),
      .qmgr_dmatx_done_ready(qmgr_dmatx_done_ready),
      .qmgr_irq_event_valid(qmgr_irq_event_valid),
      .qmgr_irq_event(qmgr_irq_event),
      .irq_qmgr_event_ready(irq_qmgr_event_ready),
      .qmgr_stats_count_valid(src_stats_count_valid[COUNT_SRC_QMGR]),
      .qmgr_stats_count(src_stats_count[COUNT_SRC_QMGR]),
      .stats_qmgr_count_ready(stats_src_count_ready[COUNT_SRC_QMGR]),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_QMGR]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_QMGR]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_QMGR])
  );

  // =========================================================================
  // dma_rx
  // =========================================================================

  hep_dma_rx u_dma_rx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .dmarx_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_DMA_RX]),
      .dmarx_cfg_reset_ack(unit_cfg_reset_ack[ACK_DMA_RX]),
      .dmarx_tlptx_req_valid(src_tlptx_req_valid[EG_SRC_DMA_RX]),
      .dmarx_tlptx_req(src_tlptx_req[EG_SRC_DMA_RX]),
      .tlptx_dmarx_req_ready(tlptx_src_req_ready[EG_SRC_DMA_RX]),
      .dmarx_tlptx_data_valid(src_tlptx_data_valid[EG_SRC_DMA_RX]),
      .dmarx_tlptx_data(src_tlptx_data[EG_SRC_DMA_RX]),
      .tlptx_dmarx_data_ready(tlptx_src_data_ready[EG_SRC_DMA_RX]),
      .dmarx_xlate_req_valid(client_xlate_req_valid[XL_CLIENT_DMA_RX]),
      .dmarx_xlate_req(client_xlate_req[XL_CLIENT_DMA_RX]),
      .xlate_dmarx_req_ready(xlate_client_req_ready[XL_CLIENT_DMA_RX]),
      .xlate_dmarx_rsp_valid(xlate_client_rsp_valid[XL_CLIENT_DMA_RX]),
      .xlate_dmarx_rsp(xlate_client_rsp[XL_CLIENT_DMA_RX]),
      .dmarx_xlate_release_valid(client_xlate_release_valid[XL_CLIENT_DMA_RX]),
      .dmarx_xlate_release(client_xlate_release[XL_CLIENT_DMA_RX]),
      .dmarx_qmgr_desc_req_valid(dmarx_qmgr_desc_req_valid),
      .dmarx_qmgr_desc_req(dmarx_qmgr_desc_req),
      .qmgr_dmarx_desc_req_ready(qmgr_dmarx_desc_req_ready),
      .qmgr_dmarx_desc_rsp_valid(qmgr_dmarx_desc_rsp_valid),
      .qmgr_dmarx_desc_rsp(qmgr_dmarx_desc_rsp),
      .dmarx_qmgr_done_valid(dmarx_qmgr_done_valid),
      .dmarx_qmgr_done(dmarx_qmgr_done),
      .qmgr_dmarx_done_ready(qmgr_dmarx_done_ready),
      .port0_dmarx_frame_valid(port0_dmarx_frame_valid),
      .port0_dmarx_frame(port0_dmarx_frame),
      .dmarx_port0_frame_ready(dmarx_port0_frame_ready),
      .dmarx_port0_rd_valid(dmarx_port0_rd_valid),
      .dmarx_port0_rd_addr(dmarx_port0_rd_addr),
      .port0_dmarx_rd_ready(port0_dmarx_rd_ready),
      .port0_dmarx_rd_data_valid(port0_dmarx_rd_data_valid),
      .port0_dmarx_rd_data(port0_dmarx_rd_data),
      .port0_dmarx_rd_next_block(port0_dmarx_rd_next_block),
      .dmarx_port0_release_valid(dmarx_port0_release_valid),
      .dmarx_port0_release_block(dmarx_port0_release_block),
      .port1_dmarx_frame_valid(port1_dmarx_frame_valid),
      .port1_dmarx_frame(port1_dmarx_frame),
      .dmarx_port1_frame_ready(dmarx_port1_frame_ready),
      .dmarx_port1_rd_valid(dmarx_port1_rd_valid),
      .dmarx_port1_rd_addr(dmarx_port1_rd_addr),
      .port1_dmarx_rd_ready(port1_dmarx_rd_ready),
      .dmarx_port_func_ready(dmarx_port_func_ready),
      .port1_dmarx_rd_data_valid(port1_dmarx_rd_data_valid),
      .port1_dmarx_rd_data(port1_dmarx_rd_data),
      .port1_dmarx_rd_next_block(port1_dmarx_rd_next_block),
      .dmarx_port1_release_valid(dmarx_port1_release_valid),
      .dmarx_port1_release_block(dmarx_port1_release_block),
      .dmarx_stats_count_valid(src_stats_count_valid[COUNT_SRC_DMA_RX]),
      .dmarx_stats_count(dmarx_stats_count),
      .stats_dmarx_count_ready(stats_src_count_ready[COUNT_SRC_DMA_RX]),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_DMA_RX]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_DMA_RX]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_DMA_RX])
  );

  // =========================================================================
  // dma_tx
  // =========================================================================

  hep_dma_tx u_dma_tx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .dmatx_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_DMA_TX]),
      .dmatx_cfg_reset_ack(unit_cfg_reset_ack[ACK_DMA_TX]),
      .dmatx_tlptx_req_valid(src_tlptx_req_valid[EG_SRC_DMA_TX]),
      .dmatx_tlptx_req(src_tlptx_req[EG_SRC_DMA_TX]),
      .tlptx_dmatx_req_ready(tlptx_src_req_ready[EG_SRC_DMA_TX]),
      .dmatx_tlptx_data_valid(src_tlptx_data_valid[EG_SRC_DMA_TX]),
      .dmatx_tlptx_data(src_tlptx_data[EG_SRC_DMA_TX]),
      .tlptx_dmatx_data_ready(tlptx_src_data_ready[EG_SRC_DMA_TX]),
      .dmatx_cpl_alloc_valid(client_cpl_alloc_valid[CPL_CLIENT_DMA_TX]),
      .dmatx_cpl_alloc(client_cpl_alloc[CPL_CLIENT_DMA_TX]),
      .cpl_dmatx_alloc_ready(cpl_client_alloc_ready[CPL_CLIENT_DMA_TX]),
      .cpl_dmatx_alloc_tag(cpl_client_alloc_tag[CPL_CLIENT_DMA_TX]),
      .cpl_dmatx_done_valid(cpl_client_done_valid[CPL_CLIENT_DMA_TX]),
      .cpl_dmatx_done(cpl_client_done[CPL_CLIENT_DMA_TX]),
      .dmatx_cpl_rd_valid(client_cpl_rd_valid[CPL_CLIENT_DMA_TX]),
      .dmatx_cpl_rd(client_cpl_rd[CPL_CLIENT_DMA_TX]),
      .cpl_dmatx_rd_data_valid(cpl_client_rd_data_valid[CPL_CLIENT_DMA_TX]),
      .cpl_dmatx_rd_data(cpl_client_rd_data[CPL_CLIENT_DMA_TX]),
      .dmatx_cpl_release_valid(client_cpl_release_valid[CPL_CLIENT_DMA_TX]),
      .dmatx_cpl_release_tag(client_cpl_release_tag[CPL_CLIENT_DMA_TX]),
      .dmatx_xlate_req_valid(client_xlate_req_valid[XL_CLIENT_DMA_TX]),
      .dmatx_xlate_req(client_xlate_req[XL_CLIENT_DMA_TX]),
      .xlate_dmatx_req_ready(xlate_client_req_ready[XL_CLIENT_DMA_TX]),
      .xlate_dmatx_rsp_valid(xlate_client_rsp_valid[XL_CLIENT_DMA_TX]),
      .xlate_dmatx_rsp(xlate_client_rsp[XL_CLIENT_DMA_TX]),
      .dmatx_xlate_release_valid(client_xlate_release_valid[XL_CLIENT_DMA_TX]),
      .dmatx_xlate_release(client_xlate_release[XL_CLIENT_DMA_TX]),
      .qmgr_dmatx_desc_valid(qmgr_dmatx_desc_valid),
      .qmgr_dmatx_desc(qmgr_dmatx_desc),
      .dmatx_qmgr_desc_ready(dmatx_qmgr_desc_ready),
      .dmatx_qmgr_func_hold(dmatx_qmgr_func_hold),
      .dmatx_qmgr_done_valid(dmatx_qmgr_done_valid),
      .dmatx_qmgr_done(dmatx_qmgr_done),
      .qmgr_dmatx_done_ready(qmgr_dmatx_done_ready),
      .dmatx_port0_valid(dmatx_port0_valid),
      .dmatx_port0_beat(dmatx_port0_beat),
      .port0_dmatx_ready(port0_dmatx_ready),
      .dmatx_port1_valid(dmatx_port1_valid),
      .dmatx_port1_beat(dmatx_port1_beat),
      .port1_dmatx_ready(port1_dmatx_ready),
      .dmatx_stats_count_valid(src_stats_count_valid[COUNT_SRC_DMA_TX]),
      .dmatx_stats_count(dmatx_stats_count),
      .stats_dmatx_count_ready(stats_src_count_ready[COUNT_SRC_DMA_TX]),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_DMA_TX]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_DMA_TX]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_DMA_TX])
  );

  // =========================================================================
  // xlate
  // =========================================================================

  hep_xlate #(
      .PAGE_1G_EN(PAGE_1G_EN)
  ) u_xlate (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .xlate_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_XLATE]),
      .xlate_cfg_reset_ack(unit_cfg_reset_ack[ACK_XLATE]),
      .xlate_tlptx_walk_valid(src_tlptx_req_valid[EG_SRC_XLATE_WALK]),
      .xlate_tlptx_walk(src_tlptx_req[EG_SRC_XLATE_WALK]),
      .tlptx_xlate_walk_ready(tlptx_src_req_ready[EG_SRC_XLATE_WALK]),
      .xlate_tlptx_record_valid(src_tlptx_req_valid[EG_SRC_XLATE_RECORD]),
      .xlate_tlptx_record(src_tlptx_req[EG_SRC_XLATE_RECORD]),
      .tlptx_xlate_record_ready(tlptx_src_req_ready[EG_SRC_XLATE_RECORD]),
      .xlate_tlptx_record_data_valid(src_tlptx_data_valid[EG_SRC_XLATE_RECORD]),
      .xlate_tlptx_record_data(src_tlptx_data[EG_SRC_XLATE_RECORD]),
      .tlptx_xlate_record_data_ready(tlptx_src_data_ready[EG_SRC_XLATE_RECORD]),
      .xlate_cpl_alloc_valid(client_cpl_alloc_valid[CPL_CLIENT_XLATE]),
      .xlate_cpl_alloc(client_cpl_alloc[CPL_CLIENT_XLATE]),
      .cpl_xlate_alloc_ready(cpl_client_alloc_ready[CPL_CLIENT_XLATE]),
      .cpl_xlate_alloc_tag(cpl_client_alloc_tag[CPL_CLIENT_XLATE]),
      .cpl_xlate_done_valid(cpl_client_done_valid[CPL_CLIENT_XLATE]),
      .cpl_xlate_done(cpl_client_done[CPL_CLIENT_XLATE]),
      .xlate_cpl_rd_valid(client_cpl_rd_valid[CPL_CLIENT_XLATE]),
      .xlate_cpl_rd(client_cpl_rd[CPL_CLIENT_XLATE]),
      .cpl_xlate_rd_data_valid(cpl_client_rd_data_valid[CPL_CLIENT_XLATE]),
      .cpl_xlate_rd_data(cpl_client_rd_data[CPL_CLIENT_XLATE]),
      .xlate_cpl_release_valid(client_cpl_release_valid[CPL_CLIENT_XLATE]),
      .xlate_cpl_release_tag(client_cpl_release_tag[CPL_CLIENT_XLATE]),
      .client_xlate_req_valid(client_xlate_req_valid),
      .client_xlate_req(client_xlate_req),
      .xlate_client_req_ready(xlate_client_req_ready),
      .xlate_client_rsp_valid(xlate_client_rsp_valid),
      .xlate_client_rsp(xlate_client_rsp),
      .client_xlate_release_valid(client_xlate_release_valid),
      .client_xlate_release(client_xlate_release),
      .xlate_irq_fault_valid(xlate_irq_fault_valid),
      .xlate_irq_fault(xlate_irq_fault),
      .irq_xlate_fault_ready(irq_xlate_fault_ready),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_XLATE]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_XLATE]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_XLATE])
  );

  // =========================================================================
  // irq
  // =========================================================================

  hep_irq u_irq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .irq_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_IRQ]),
      .irq_cfg_reset_ack(unit_cfg_reset_ack[ACK_IRQ]),
      .irq_tlptx_req_valid(src_tlptx_req_valid[EG_SRC_IRQ]),
      .irq_tlptx_req(src_tlptx_req[EG_SRC_IRQ]),
      .tlptx_irq_req_ready(tlptx_src_req_ready[EG_SRC_IRQ]),
      .irq_tlptx_data_valid(src_tlptx_data_valid[EG_SRC_IRQ]),
      .irq_tlptx_data(src_tlptx_data[EG_SRC_IRQ]),
      .tlptx_irq_data_ready(tlptx_src_data_ready[EG_SRC_IRQ]),
      .xlate_irq_fault_valid(xlate_irq_fault_valid),
      .xlate_irq_fault(xlate_irq_fault),
      .irq_xlate_fault_ready(irq_xlate_fault_ready),
      .qmgr_irq_event_valid(qmgr_irq_event_valid),
      .qmgr_irq_event(qmgr_irq_event),
      .irq_qmgr_event_ready(irq_qmgr_event_ready),
      .mmio_irq_event_valid(mmio_irq_event_valid),
      .mmio_irq_event(mmio_irq_event),
      .irq_mmio_event_ready(irq_mmio_event_ready),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_IRQ]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_IRQ]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_IRQ])
  );

  // =========================================================================
  // parser0
  // =========================================================================

  hep_parser #(
      .PORT_INDEX(0)
  ) u_parser0 (
      .clk(clk),
      .rst_n(rst_sync_n),
      .port_parser_beat_valid(port0_parser0_beat_valid),
      .port_parser_beat(port0_parser0_beat),
      .port_parser_sof(port0_parser0_sof),
      .parser_cls_key_valid(parser0_cls_key_valid),
      .parser_cls_key(parser0_cls_key)
  );

  // =========================================================================
  // parser1
  // =========================================================================

  hep_parser #(
      .PORT_INDEX(1)
  ) u_parser1 (
      .clk(clk),
      .rst_n(rst_sync_n),
      .port_parser_beat_valid(port1_parser1_beat_valid),
      .port_parser_beat(port1_parser1_beat),
      .port_parser_sof(port1_parser1_sof),
      .parser_cls_key_valid(parser1_cls_key_valid),
      .parser_cls_key(parser1_cls_key)
  );

  // =========================================================================
  // classify
  // =========================================================================

  hep_classify #(
      .ACL_EN(ACL_EN)
  ) u_classify (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .cls_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_CLASSIFY]),
      .cls_cfg_reset_ack(unit_cfg_reset_ack[ACK_CLASSIFY]),
      .parser0_cls_key_valid(parser0_cls_key_valid),
      .parser0_cls_key(parser0_cls_key),
      .cls_port0_verdict_valid(cls_port0_verdict_valid),
      .cls_port0_verdict(cls_port0_verdict),
      .parser1_cls_key_valid(parser1_cls_key_valid),
      .parser1_cls_key(parser1_cls_key),
      .cls_port1_verdict_valid(cls_port1_verdict_valid),
      .cls_port1_verdict(cls_port1_verdict),
      .cls_flow_lookup_valid(cls_flow_lookup_valid),
      .cls_flow_lookup_key(cls_flow_lookup_key),
      .flow_cls_lookup_ready(flow_cls_lookup_ready),
      .flow_cls_rsp_valid(flow_cls_rsp_valid),
      .flow_cls_rsp(flow_cls_rsp),
      .cls_acl_lookup_valid(cls_acl_lookup_valid),
      .cls_acl_lookup_key(cls_acl_lookup_key),
      .acl_cls_rsp_valid(acl_cls_rsp_valid),
      .acl_cls_rsp(acl_cls_rsp),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_CLASSIFY]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_CLASSIFY]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_CLASSIFY])
  );

  // =========================================================================
  // flow
  // =========================================================================

  hep_flow_table u_flow (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .flow_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_FLOW]),
      .flow_cfg_reset_ack(unit_cfg_reset_ack[ACK_FLOW]),
      .cls_flow_lookup_valid(cls_flow_lookup_valid),
      .cls_flow_lookup_key(cls_flow_lookup_key),
      .flow_cls_lookup_ready(flow_cls_lookup_ready),
      .flow_cls_rsp_valid(flow_cls_rsp_valid),
      .flow_cls_rsp(flow_cls_rsp),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_FLOW]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_FLOW]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_FLOW])
  );

  if (ACL_EN) begin : g_acl
    // =======================================================================
    // acl
    // =======================================================================

    hep_acl u_acl (
        .clk(clk),
        .rst_n(rst_sync_n),
        .cfg_func_ctrl(cfg_func_ctrl),
        .cls_acl_lookup_valid(cls_acl_lookup_valid),
        .cls_acl_lookup_key(cls_acl_lookup_key),
        .acl_cls_rsp_valid(acl_cls_rsp_valid),
        .acl_cls_rsp(acl_cls_rsp),
        .mmio_reg_req(mmio_reg_req),
        .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_ACL]),
        .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_ACL]),
        .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_ACL])
    );

  end else begin : g_no_acl
    // The classifier ignores ACL responses in this build
    assign acl_cls_rsp_valid = 1'b0;
    assign acl_cls_rsp       = '0;
    assign reg_mmio_rsp_valid[REG_TGT_ACL] = mmio_reg_req_valid[REG_TGT_ACL] & ~mmio_reg_req.write;
    assign reg_mmio_rsp[REG_TGT_ACL]       = '0;
  end

  // =========================================================================
  // stats
  // =========================================================================

  // Sources of single events count one frame each
  function automatic count_batch_t count_one(count_event_t single);
    return '{func: single.func, counter: single.counter, amount: COUNT_AMOUNT_W'(1)};
  endfunction

  assign src_stats_count[COUNT_SRC_PORT0]  = count_one(port0_stats_count);
  assign src_stats_count[COUNT_SRC_PORT1]  = count_one(port1_stats_count);
  assign src_stats_count[COUNT_SRC_DMA_RX] = count_one(dmarx_stats_count);
  assign src_stats_count[COUNT_SRC_DMA_TX] = count_one(dmatx_stats_count);

  hep_stats u_stats (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_func_ctrl(cfg_func_ctrl),
      .src_stats_count_valid(src_stats_count_valid),
      .src_stats_count(src_stats_count),
      .stats_src_count_ready(stats_src_count_ready),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_STATS]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_STATS]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_STATS])
  );

  // =========================================================================
  // port0
  // =========================================================================

  hep_port #(
      .PORT_INDEX(0)
  ) u_port0 (
      .clk(clk),
      .rst_n(rst_sync_n),
      .mac_rx_tdata(mac0_rx_tdata),
      .mac_rx_tkeep(mac0_rx_tkeep),
      .mac_rx_tvalid(mac0_rx_tvalid),
      .mac_rx_tlast(mac0_rx_tlast),
      .mac_rx_tuser(mac0_rx_tuser),
      .mac_tx_tdata(mac0_tx_tdata),
      .mac_tx_tkeep(mac0_tx_tkeep),
      .mac_tx_tvalid(mac0_tx_tvalid),
      .mac_tx_tlast(mac0_tx_tlast),
      .mac_tx_tuser(mac0_tx_tuser),
      .mac_tx_tready(mac0_tx_tready),
      .cfg_func_ctrl(cfg_func_ctrl),
      .port_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_PORT0]),
      .port_cfg_reset_ack(unit_cfg_reset_ack[ACK_PORT0]),
      .port_parser_beat_valid(port0_parser0_beat_valid),
      .port_parser_beat(port0_parser0_beat),
      .port_parser_sof(port0_parser0_sof),
      .cls_port_verdict_valid(cls_port0_verdict_valid),
      .cls_port_verdict(cls_port0_verdict),
      .port_dmarx_frame_valid(port0_dmarx_frame_valid),
      .port_dmarx_frame(port0_dmarx_frame),
      .dmarx_port_frame_ready(dmarx_port0_frame_ready),
      .dmarx_port_func_ready(dmarx_port_func_ready),
      .dmarx_port_rd_valid(dmarx_port0_rd_valid),
      .dmarx_port_rd_addr(dmarx_port0_rd_addr),
      .port_dmarx_rd_ready(port0_dmarx_rd_ready),
      .port_dmarx_rd_data_valid(port0_dmarx_rd_data_valid),
      .port_dmarx_rd_data(port0_dmarx_rd_data),
      .port_dmarx_rd_next_block(port0_dmarx_rd_next_block),
      .dmarx_port_release_valid(dmarx_port0_release_valid),
      .dmarx_port_release_block(dmarx_port0_release_block),
      .dmatx_port_valid(dmatx_port0_valid),
      .dmatx_port_beat(dmatx_port0_beat),
      .port_dmatx_ready(port0_dmatx_ready),
      .port_peer_fwd_valid(port0_port1_fwd_valid),
      .port_peer_fwd_beat(port0_port1_fwd_beat),
      .peer_port_fwd_ready(port1_port0_fwd_ready),
      .peer_port_fwd_valid(port1_port0_fwd_valid),
      .peer_port_fwd_beat(port1_port0_fwd_beat),
      .port_peer_fwd_ready(port0_port1_fwd_ready),
      .port_stats_count_valid(src_stats_count_valid[COUNT_SRC_PORT0]),
      .port_stats_count(port0_stats_count),
      .stats_port_count_ready(stats_src_count_ready[COUNT_SRC_PORT0]),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_PORT0]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_PORT0]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_PORT0])
  );

  // =========================================================================
  // port1
  // =========================================================================

  hep_port #(
      .PORT_INDEX(1)
  ) u_port1 (
      .clk(clk),
      .rst_n(rst_sync_n),
      .mac_rx_tdata(mac1_rx_tdata),
      .mac_rx_tkeep(mac1_rx_tkeep),
      .mac_rx_tvalid(mac1_rx_tvalid),
      .mac_rx_tlast(mac1_rx_tlast),
      .mac_rx_tuser(mac1_rx_tuser),
      .mac_tx_tdata(mac1_tx_tdata),
      .mac_tx_tkeep(mac1_tx_tkeep),
      .mac_tx_tvalid(mac1_tx_tvalid),
      .mac_tx_tlast(mac1_tx_tlast),
      .mac_tx_tuser(mac1_tx_tuser),
      .mac_tx_tready(mac1_tx_tready),
      .cfg_func_ctrl(cfg_func_ctrl),
      .port_cfg_quiesce_ack(unit_cfg_quiesce_ack[ACK_PORT1]),
      .port_cfg_reset_ack(unit_cfg_reset_ack[ACK_PORT1]),
      .port_parser_beat_valid(port1_parser1_beat_valid),
      .port_parser_beat(port1_parser1_beat),
      .port_parser_sof(port1_parser1_sof),
      .cls_port_verdict_valid(cls_port1_verdict_valid),
      .cls_port_verdict(cls_port1_verdict),
      .port_dmarx_frame_valid(port1_dmarx_frame_valid),
      .port_dmarx_frame(port1_dmarx_frame),
      .dmarx_port_frame_ready(dmarx_port1_frame_ready),
      .dmarx_port_func_ready(dmarx_port_func_ready),
      .dmarx_port_rd_valid(dmarx_port1_rd_valid),
      .dmarx_port_rd_addr(dmarx_port1_rd_addr),
      .port_dmarx_rd_ready(port1_dmarx_rd_ready),
      .port_dmarx_rd_data_valid(port1_dmarx_rd_data_valid),
      .port_dmarx_rd_data(port1_dmarx_rd_data),
      .port_dmarx_rd_next_block(port1_dmarx_rd_next_block),
      .dmarx_port_release_valid(dmarx_port1_release_valid),
      .dmarx_port_release_block(dmarx_port1_release_block),
      .dmatx_port_valid(dmatx_port1_valid),
      .dmatx_port_beat(dmatx_port1_beat),
      .port_dmatx_ready(port1_dmatx_ready),
      .peer_port_fwd_valid(port0_port1_fwd_valid),
      .peer_port_fwd_beat(port0_port1_fwd_beat),
      .port_peer_fwd_ready(port1_port0_fwd_ready),
      .port_peer_fwd_valid(port1_port0_fwd_valid),
      .port_peer_fwd_beat(port1_port0_fwd_beat),
      .peer_port_fwd_ready(port0_port1_fwd_ready),
      .port_stats_count_valid(src_stats_count_valid[COUNT_SRC_PORT1]),
      .port_stats_count(port1_stats_count),
      .stats_port_count_ready(stats_src_count_ready[COUNT_SRC_PORT1]),
      .mmio_reg_req(mmio_reg_req),
      .mmio_reg_req_valid(mmio_reg_req_valid[REG_TGT_PORT1]),
      .reg_mmio_rsp_valid(reg_mmio_rsp_valid[REG_TGT_PORT1]),
      .reg_mmio_rsp(reg_mmio_rsp[REG_TGT_PORT1])
  );

endmodule
