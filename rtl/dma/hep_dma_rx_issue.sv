// =============================================================================
// hep_dma_rx_issue.sv : RX DMA write scheduling and egress requests
// =============================================================================

module hep_dma_rx_issue
  import hep_pkg::*;
  import hep_dma_rx_pkg::*;
#(
  parameter  int unsigned CONTEXTS    = DMA_RX_CTX,
  parameter  int unsigned ISSUE_DEPTH = 8,
  localparam int unsigned CTX_W       = $clog2(CONTEXTS),
  localparam int unsigned PAGE_HI_W   = ADDR_W - PAGE_SHIFT
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  func_ctrl_t                      cfg_func_ctrl,
  input  logic          [   CONTEXTS-1:0] want_sched,
  input  ctx_frame_t                      frame_q                  [CONTEXTS],
  input  ctx_progress_t                   progress_q               [CONTEXTS],
  input  logic          [  PAGE_HI_W-1:0] phys_page_q              [CONTEXTS],
  input  logic                            alloc,
  input  logic          [      CTX_W-1:0] alloc_ctx,
  input  logic          [PKT_BLOCK_W-1:0] alloc_block,
  output logic                            sched_pick,
  output logic          [      CTX_W-1:0] sched_grant_ctx,
  output logic                            sched_valid_s2,
  output logic          [      CTX_W-1:0] sched_ctx_s2,
  output logic          [            8:0] sched_length_s2,
  output logic                            req_accept,
  output logic          [      CTX_W-1:0] issue_head_ctx,
  output logic                            sent_valid,
  output logic          [      CTX_W-1:0] sent_ctx,
  output logic                            dmarx_tlptx_req_valid,
  output egress_req_t                     dmarx_tlptx_req,
  input  logic                            tlptx_dmarx_req_ready,
  output logic                            dmarx_tlptx_data_valid,
  output egress_data_t                    dmarx_tlptx_data,
  input  logic                            tlptx_dmarx_data_ready,
  output logic                            dmarx_port0_rd_valid,
  output pkt_addr_t                       dmarx_port0_rd_addr,
  input  logic                            port0_dmarx_rd_ready,
  input  logic                            port0_dmarx_rd_data_valid,
  input  logic          [     DATA_W-1:0] port0_dmarx_rd_data,
  input  logic          [PKT_BLOCK_W-1:0] port0_dmarx_rd_next_block,
  output logic                            dmarx_port1_rd_valid,
  output pkt_addr_t                       dmarx_port1_rd_addr,
  input  logic                            port1_dmarx_rd_ready,
  input  logic                            port1_dmarx_rd_data_valid,
  input  logic          [     DATA_W-1:0] port1_dmarx_rd_data,
  input  logic          [PKT_BLOCK_W-1:0] port1_dmarx_rd_next_block
);

  localparam int unsigned ISSUE_W = $clog2(ISSUE_DEPTH + 1);

  // ===========================================================================
  // Write scheduling
  // ===========================================================================

  // S0 picks a context, S1 sizes its next write, S2 queues it and updates
  // the context. A context stays out of S0 until its S2 update is written.
  logic               sched_grant_valid;
  logic               sched_room;
  logic               sched_valid_s1;
  logic [  CTX_W-1:0] sched_ctx_s1;
  logic [ ADDR_W-1:0] sched_addr_s2;
  logic [        7:0] sched_written_s2;
  logic [        8:0] mps_bytes;
  logic [        8:0] chunk_s1;
  logic [        8:0] length_s1;
  logic [ISSUE_W-1:0] issue_count;
  logic [ISSUE_W-1:0] cmd_count;
  logic               issue_push_ready;
  logic               cmd_push_ready;

  assign mps_bytes = (cfg_func_ctrl.mps == MPS_128) ? 9'd128 : 9'd256;

  // Both queues keep room for the writes in S1 and S2
  assign sched_room = (32'(issue_count) + 32'(sched_valid_s1) + 32'(sched_valid_s2) <
                       ISSUE_DEPTH) &&
                      (32'(cmd_count) + 32'(sched_valid_s1) + 32'(sched_valid_s2) < ISSUE_DEPTH);
  assign sched_pick = sched_grant_valid && sched_room;

  hep_rr_arbiter #(
    .COUNT(CONTEXTS)
  ) u_sched_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (want_sched),
    .advance    (sched_pick),
    .grant_valid(sched_grant_valid),
    .grant_index(sched_grant_ctx)
  );

  // Writes end at the next MPS-aligned address, which also keeps them
  // inside a 4 KB page
  assign chunk_s1 = mps_bytes - (9'(progress_q[sched_ctx_s1].offset) & (mps_bytes - 9'd1));
  assign length_s1 = (FRAME_LEN_W'(chunk_s1) < progress_q[sched_ctx_s1].page_left) ?
                     chunk_s1 : 9'(progress_q[sched_ctx_s1].page_left);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_s1 <= 1'b0;
      sched_valid_s2 <= 1'b0;
    end else begin
      sched_valid_s1 <= sched_pick;
      sched_valid_s2 <= sched_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_pick) begin
      sched_ctx_s1 <= sched_grant_ctx;
    end
    if (sched_valid_s1) begin
      sched_ctx_s2     <= sched_ctx_s1;
      sched_length_s2  <= length_s1;
      sched_addr_s2    <= {phys_page_q[sched_ctx_s1], progress_q[sched_ctx_s1].offset};
      sched_written_s2 <= progress_q[sched_ctx_s1].written[7:0];
    end
  end

  // Egress requests
  egress_req_t issue_push_req;

  assign issue_push_req = '{
      kind: EG_MEM_WR,
      func: frame_q[sched_ctx_s2].func,
      tag: '0,
      addr: sched_addr_s2,
      byte_count: BYTE_COUNT_W'(sched_length_s2),
      cpl_requester_id: '0,
      cpl_status: CPL_SC,
      cpl_byte_count: '0,
      cpl_lower_addr: '0,
      cpl_tc: '0,
      cpl_attr: '0,
      msg_code: MSG_ERR_COR
    };


  hep_fifo #(
    .WIDTH($bits(egress_req_t) + CTX_W),
    .DEPTH(ISSUE_DEPTH)
  ) u_issue_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(sched_valid_s2),
    .push_ready_o(issue_push_ready),
    .push_data_i ({issue_push_req, sched_ctx_s2}),
    .pop_valid_o (dmarx_tlptx_req_valid),
    .pop_ready_i (tlptx_dmarx_req_ready),
    .pop_data_o  ({dmarx_tlptx_req, issue_head_ctx}),
    .count_o     (issue_count)
  );

  assign req_accept = dmarx_tlptx_req_valid && tlptx_dmarx_req_ready;

  // Payload reads, in the same order
  logic             cmd_valid;
  logic             cmd_ready;
  logic [CTX_W-1:0] cmd_ctx;
  logic             cmd_port;
  logic [      7:0] cmd_offset;
  logic [      8:0] cmd_length;

  hep_fifo #(
    .WIDTH(CTX_W + 1 + 8 + 9),
    .DEPTH(ISSUE_DEPTH)
  ) u_cmd_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(sched_valid_s2),
    .push_ready_o(cmd_push_ready),
    .push_data_i({
      sched_ctx_s2, frame_q[sched_ctx_s2].port, sched_written_s2[7:0], sched_length_s2
    }),
    .pop_valid_o(cmd_valid),
    .pop_ready_i(cmd_ready),
    .pop_data_o({cmd_ctx, cmd_port, cmd_offset, cmd_length}),
    .count_o(cmd_count)
  );


  hep_dma_rx_read #(
    .CONTEXTS(CONTEXTS),
    .TLPS_MAX(CONTEXTS * CTX_TLPS_MAX)
  ) u_read (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_valid         (alloc),
    .init_ctx           (alloc_ctx),
    .init_block         (alloc_block),
    .cmd_valid          (cmd_valid),
    .cmd_ready          (cmd_ready),
    .cmd_ctx            (cmd_ctx),
    .cmd_port           (cmd_port),
    .cmd_offset         (cmd_offset),
    .cmd_length         (cmd_length),
    .port0_rd_valid     (dmarx_port0_rd_valid),
    .port0_rd_addr      (dmarx_port0_rd_addr),
    .port0_rd_ready     (port0_dmarx_rd_ready),
    .port0_rd_data_valid(port0_dmarx_rd_data_valid),
    .port0_rd_data      (port0_dmarx_rd_data),
    .port0_rd_next_block(port0_dmarx_rd_next_block),
    .port1_rd_valid     (dmarx_port1_rd_valid),
    .port1_rd_addr      (dmarx_port1_rd_addr),
    .port1_rd_ready     (port1_dmarx_rd_ready),
    .port1_rd_data_valid(port1_dmarx_rd_data_valid),
    .port1_rd_data      (port1_dmarx_rd_data),
    .port1_rd_next_block(port1_dmarx_rd_next_block),
    .req_accept         (req_accept),
    .data_valid         (dmarx_tlptx_data_valid),
    .data               (dmarx_tlptx_data),
    .data_ready         (tlptx_dmarx_data_ready),
    .sent_valid         (sent_valid),
    .sent_ctx           (sent_ctx)
  );


endmodule
