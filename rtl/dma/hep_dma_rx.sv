// =============================================================================
// hep_dma_rx.sv : RX frame contexts and host writes
// =============================================================================

module hep_dma_rx
  import hep_pkg::*;
  import hep_dma_rx_pkg::*;
#(
  parameter int unsigned CONTEXTS     = DMA_RX_CTX,
  parameter int unsigned ISSUE_DEPTH  = 8,
  parameter int unsigned FINISH_DEPTH = 4
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  func_ctrl_t                     cfg_func_ctrl,
  output logic         [   NUM_FUNC-1:0] dmarx_cfg_quiesce_ack,
  output logic         [   NUM_FUNC-1:0] dmarx_cfg_reset_ack,
  output logic                           dmarx_tlptx_req_valid,
  output egress_req_t                    dmarx_tlptx_req,
  input  logic                           tlptx_dmarx_req_ready,
  output logic                           dmarx_tlptx_data_valid,
  output egress_data_t                   dmarx_tlptx_data,
  input  logic                           tlptx_dmarx_data_ready,
  output logic                           dmarx_xlate_req_valid,
  output xlate_req_t                     dmarx_xlate_req,
  input  logic                           xlate_dmarx_req_ready,
  input  logic                           xlate_dmarx_rsp_valid,
  input  xlate_rsp_t                     xlate_dmarx_rsp,
  output logic                           dmarx_xlate_release_valid,
  output pin_release_t                   dmarx_xlate_release,
  output logic                           dmarx_qmgr_desc_req_valid,
  output desc_req_t                      dmarx_qmgr_desc_req,
  input  logic                           qmgr_dmarx_desc_req_ready,
  input  logic                           qmgr_dmarx_desc_rsp_valid,
  input  desc_rsp_t                      qmgr_dmarx_desc_rsp,
  output logic                           dmarx_qmgr_done_valid,
  output desc_done_t                     dmarx_qmgr_done,
  input  logic                           qmgr_dmarx_done_ready,
  input  logic                           port0_dmarx_frame_valid,
  input  rx_frame_t                      port0_dmarx_frame,
  output logic                           dmarx_port0_frame_ready,
  output logic                           dmarx_port0_rd_valid,
  output pkt_addr_t                      dmarx_port0_rd_addr,
  input  logic                           port0_dmarx_rd_ready,
  input  logic                           port0_dmarx_rd_data_valid,
  input  logic         [     DATA_W-1:0] port0_dmarx_rd_data,
  input  logic         [PKT_BLOCK_W-1:0] port0_dmarx_rd_next_block,
  output logic                           dmarx_port0_release_valid,
  output logic         [PKT_BLOCK_W-1:0] dmarx_port0_release_block,
  input  logic                           port1_dmarx_frame_valid,
  input  rx_frame_t                      port1_dmarx_frame,
  output logic                           dmarx_port1_frame_ready,
  output logic                           dmarx_port1_rd_valid,
  output pkt_addr_t                      dmarx_port1_rd_addr,
  input  logic                           port1_dmarx_rd_ready,
  input  logic                           port1_dmarx_rd_data_valid,
  input  logic         [     DATA_W-1:0] port1_dmarx_rd_data,
  input  logic         [PKT_BLOCK_W-1:0] port1_dmarx_rd_next_block,
  output logic                           dmarx_port1_release_valid,
  output logic         [PKT_BLOCK_W-1:0] dmarx_port1_release_block,
  output logic                           dmarx_stats_count_valid,
  output count_event_t                   dmarx_stats_count,
  input  logic                           stats_dmarx_count_ready,
  input  reg_req_t                       mmio_reg_req,
  input  logic                           mmio_reg_req_valid,
  output logic                           reg_mmio_rsp_valid,
  output reg_rsp_t                       reg_mmio_rsp
);

  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned ISSUE_W = $clog2(ISSUE_DEPTH + 1);
  localparam int unsigned CAP_W = 6;
  localparam int unsigned FUNC_SPAN = 1 << FUNC_W;
  localparam int unsigned PAGE_HI_W = ADDR_W - PAGE_SHIFT;
  localparam logic [CAP_W-1:0] CAP_RESET = CAP_W'(32);
  localparam logic [9:0] CAP_REGION = PF_DMA_RX_BASE[19:10];

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Function state padded to the whole index range. An index above the last
  // VF then reads as a closed function rather than past the end.
  logic [FUNC_SPAN-1:0] func_open;
  logic [FUNC_SPAN-1:0] func_quiesce;
  logic [    CAP_W-1:0] cap_view     [FUNC_SPAN];
  logic [    CAP_W-1:0] held_view    [FUNC_SPAN];

  logic [    CAP_W-1:0] ctx_cap_q    [ NUM_FUNC];
  logic [   FUNC_W-1:0] reg_func;
  logic                 reg_hit;

  assign reg_func = mmio_reg_req.offset[9:3];
  assign reg_hit  = !mmio_reg_req.vf_bar && (mmio_reg_req.offset[19:10] == CAP_REGION) &&
                    (mmio_reg_req.offset[2:0] == 3'd0) && (reg_func < FUNC_W'(NUM_FUNC));

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_cap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_cap_q[f] <= CAP_RESET;
      end else if (cfg_func_ctrl.reset_req[PF_FUNC]) begin
        ctx_cap_q[f] <= CAP_RESET;
      end else if (mmio_reg_req_valid && mmio_reg_req.write && reg_hit &&
                   mmio_reg_req.byte_enable[0] && reg_func == FUNC_W'(f)) begin
        ctx_cap_q[f] <= mmio_reg_req.wdata[CAP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
      reg_mmio_rsp       <= '0;
    end else begin
      reg_mmio_rsp_valid <= mmio_reg_req_valid && !mmio_reg_req.write;
      if (mmio_reg_req_valid && !mmio_reg_req.write) begin
        reg_mmio_rsp.rdata <= reg_hit ? 64'(cap_view[reg_func]) : '0;
      end
    end
  end

  // ===========================================================================
  // Context storage
  // ===========================================================================

  ctx_frame_t                    frame_q        [CONTEXTS];
  ctx_progress_t                 progress_q     [CONTEXTS];
  logic          [PAGE_HI_W-1:0] iova_page_q    [CONTEXTS];
  logic          [PAGE_HI_W-1:0] phys_page_q    [CONTEXTS];
  logic          [PAGE_HI_W-1:0] prefetch_page_q[CONTEXTS];
  logic          [NUM_FUNC-1:0][CAP_W-1:0] held_q;

  logic          [ CONTEXTS-1:0] ctx_free;
  logic          [ CONTEXTS-1:0] want_desc;
  logic          [ CONTEXTS-1:0] want_pin;
  logic          [ CONTEXTS-1:0] want_prefetch;
  logic          [ CONTEXTS-1:0] want_release;
  logic          [ CONTEXTS-1:0] want_sched;
  logic          [ CONTEXTS-1:0] want_finish;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_want
    ctx_state_e                   state;
    logic                         aborting;
    logic       [TLP_COUNT_W-1:0] send_pending;

    assign state = progress_q[c].state;
    assign aborting = progress_q[c].aborting;
    assign send_pending = progress_q[c].send_pending;
    assign ctx_free[c] = (state == CTX_FREE);
    assign want_desc[c] = (state == CTX_DESC_REQ) && !aborting;
    assign want_pin[c] = (state == CTX_PIN_REQ) && !aborting;
    assign want_prefetch[c] = (progress_q[c].prefetch_count != '0) && !aborting &&
                              (state != CTX_FREE) && (state != CTX_FINISH);
    assign want_release[c] = (state == CTX_RELEASE);
    assign want_sched[c]    = (state == CTX_ISSUE) && !aborting && !progress_q[c].sched_busy &&
                              (progress_q[c].page_left != '0) &&
                              (send_pending < TLP_COUNT_W'(CTX_TLPS_MAX));
    assign want_finish[c] = (state == CTX_FINISH) && (send_pending == '0);
  end

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic                  intake_valid_q;
  rx_frame_t             intake_frame_q;
  logic                  intake_port_q;
  logic                  intake_prefer_q;
  logic                  intake_take;
  logic                  intake_pick;
  logic                  intake_done;
  logic                  intake_disabled;
  logic                  intake_over_cap;
  logic                  intake_drop;
  logic                  alloc;
  logic      [CTX_W-1:0] alloc_ctx;
  logic                  finish_from_intake;

  assign intake_take = !intake_valid_q || intake_done;

  // Alternate between the ports when both offer a frame
  assign intake_pick = port1_dmarx_frame_valid && (!port0_dmarx_frame_valid || intake_prefer_q);

  assign dmarx_port0_frame_ready = intake_take && !intake_pick;
  assign dmarx_port1_frame_ready = intake_take && intake_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q  <= 1'b0;
      intake_port_q   <= 1'b0;
      intake_prefer_q <= 1'b0;
    end else if (intake_take) begin
      intake_valid_q <= port0_dmarx_frame_valid || port1_dmarx_frame_valid;
      intake_port_q  <= intake_pick;
      if (port0_dmarx_frame_valid || port1_dmarx_frame_valid) begin
        intake_prefer_q <= !intake_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_take) begin
      intake_frame_q <= intake_pick ? port1_dmarx_frame : port0_dmarx_frame;
    end
  end

  assign func_open = {
    {(FUNC_SPAN - NUM_FUNC) {1'b0}},
    cfg_func_ctrl.enable & cfg_func_ctrl.bus_master & ~cfg_func_ctrl.quiesce_req
  };
  assign func_quiesce = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, cfg_func_ctrl.quiesce_req};

  for (genvar f = 0; f < FUNC_SPAN; f++) begin : g_view
    if (f < NUM_FUNC) begin : g_real
      assign cap_view[f]  = ctx_cap_q[f];
      assign held_view[f] = held_q[f];
    end else begin : g_pad
      assign cap_view[f]  = '0;
      assign held_view[f] = '0;
    end
  end

  assign intake_disabled = !func_open[intake_frame_q.func];
  // The cap drops a frame only while other contexts are free. With every
  // context busy the frame waits in the packet buffer, because a drop there
  // would turn an ordinary miss burst into loss.
  assign intake_over_cap = (held_view[intake_frame_q.func] >= cap_view[intake_frame_q.func])
                         && (|ctx_free);
  assign intake_drop     = intake_valid_q && (intake_disabled || intake_over_cap);

  always_comb begin
    alloc_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_free[c]) alloc_ctx = CTX_W'(c);
    end
  end

  assign alloc       = intake_valid_q && !intake_drop && (|ctx_free);
  assign intake_done = alloc || finish_from_intake;

  // ===========================================================================
  // Descriptor requests
  // ===========================================================================

  logic             desc_grant_valid;
  logic [CTX_W-1:0] desc_grant_ctx;
  logic             desc_load;

  assign desc_load = desc_grant_valid && (!dmarx_qmgr_desc_req_valid || qmgr_dmarx_desc_req_ready);

  hep_rr_arbiter #(
    .COUNT(CONTEXTS)
  ) u_desc_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (want_desc),
    .advance    (desc_load),
    .grant_valid(desc_grant_valid),
    .grant_index(desc_grant_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmarx_qmgr_desc_req_valid <= 1'b0;
      dmarx_qmgr_desc_req       <= '0;
    end else if (desc_load) begin
      dmarx_qmgr_desc_req_valid <= 1'b1;
      dmarx_qmgr_desc_req <= '{
        ctx: XL_CTX_W'(desc_grant_ctx),
        func: frame_q[desc_grant_ctx].func,
        queue: frame_q[desc_grant_ctx].local_queue
      };
    end else if (qmgr_dmarx_desc_req_ready) begin
      dmarx_qmgr_desc_req_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Translation requests and releases
  // ===========================================================================

  logic             pin_grant_valid;
  logic [CTX_W-1:0] pin_grant_ctx;
  logic             prefetch_grant_valid;
  logic [CTX_W-1:0] prefetch_grant_ctx;
  logic             xlate_open;
  logic             pin_load;
  logic             prefetch_load;

  assign xlate_open    = !dmarx_xlate_req_valid || xlate_dmarx_req_ready;
  assign pin_load      = xlate_open && pin_grant_valid;
  assign prefetch_load = xlate_open && !pin_grant_valid && prefetch_grant_valid;

  hep_rr_arbiter #(
    .COUNT(CONTEXTS)
  ) u_pin_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (want_pin),
    .advance    (pin_load),
    .grant_valid(pin_grant_valid),
    .grant_index(pin_grant_ctx)
  );

  hep_rr_arbiter #(
    .COUNT(CONTEXTS)
  ) u_prefetch_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (want_prefetch),
    .advance    (prefetch_load),
    .grant_valid(prefetch_grant_valid),
    .grant_index(prefetch_grant_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmarx_xlate_req_valid <= 1'b0;
      dmarx_xlate_req       <= '0;
    end else if (pin_load) begin
      dmarx_xlate_req_valid <= 1'b1;
      dmarx_xlate_req <= '{
        ctx: XL_CTX_W'(pin_grant_ctx),
        func: frame_q[pin_grant_ctx].func,
        iova: {iova_page_q[pin_grant_ctx], progress_q[pin_grant_ctx].offset},
        access : ACCESS_WRITE,
        pin: 1'b1
      };
    end else if (prefetch_load) begin
      dmarx_xlate_req_valid <= 1'b1;
      dmarx_xlate_req <= '{
        ctx: XL_CTX_W'(prefetch_grant_ctx),
        func: frame_q[prefetch_grant_ctx].func,
        iova: {prefetch_page_q[prefetch_grant_ctx], PAGE_SHIFT'(0)},
        access : ACCESS_WRITE,
        pin: 1'b0
      };
    end else if (xlate_dmarx_req_ready) begin
      dmarx_xlate_req_valid <= 1'b0;
    end
  end

  logic             release_grant_valid;
  logic [CTX_W-1:0] release_grant_ctx;

  hep_rr_arbiter #(
    .COUNT(CONTEXTS)
  ) u_release_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (want_release),
    .advance    (1'b1),
    .grant_valid(release_grant_valid),
    .grant_index(release_grant_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmarx_xlate_release_valid <= 1'b0;
      dmarx_xlate_release       <= '0;
    end else begin
      dmarx_xlate_release_valid <= release_grant_valid;
      if (release_grant_valid) begin
        dmarx_xlate_release <= '{
          ctx: XL_CTX_W'(release_grant_ctx),
          handle: progress_q[release_grant_ctx].handle
        };
      end
    end
  end

  // ===========================================================================
  // Write scheduling
  // ===========================================================================

  // S0 picks a context, S1 sizes its next write, S2 queues it and updates
  // the context. A context stays out of S0 until its S2 update is written.
  logic               sched_grant_valid;
  logic [  CTX_W-1:0] sched_grant_ctx;
  logic               sched_room;
  logic               sched_pick;
  logic               sched_valid_s1;
  logic [  CTX_W-1:0] sched_ctx_s1;
  logic               sched_valid_s2;
  logic [  CTX_W-1:0] sched_ctx_s2;
  logic [        8:0] sched_length_s2;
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

  logic [CTX_W-1:0] issue_head_ctx;
  logic             req_accept;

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

  logic             sent_valid;
  logic [CTX_W-1:0] sent_ctx;

  hep_dma_rx_read #(
    .CONTEXTS(CONTEXTS),
    .TLPS_MAX(CONTEXTS * CTX_TLPS_MAX)
  ) u_read (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_valid         (alloc),
    .init_ctx           (alloc_ctx),
    .init_block         (intake_frame_q.block),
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

  // ===========================================================================
  // Frame outcomes
  // ===========================================================================

  logic                          finish_grant_valid;
  logic        [      CTX_W-1:0] finish_grant_ctx;
  logic                          finish_push_ready;
  logic                          finish_from_ctx;
  logic                          finish_push;
  finish_rec_t                   finish_push_rec;
  logic                          finish_port;
  logic        [PKT_BLOCK_W-1:0] finish_block;

  hep_rr_arbiter #(
    .COUNT(CONTEXTS)
  ) u_finish_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (want_finish),
    .advance    (finish_from_ctx),
    .grant_valid(finish_grant_valid),
    .grant_index(finish_grant_ctx)
  );

  // Contexts first, intake drops when no context finishes
  assign finish_from_ctx    = finish_grant_valid && finish_push_ready;
  assign finish_from_intake = !finish_grant_valid && finish_push_ready && intake_drop;
  assign finish_push        = finish_from_ctx || finish_from_intake;

  always_comb begin
    if (finish_from_ctx) begin
      finish_push_rec = '{
        func: frame_q[finish_grant_ctx].func,
        counter: progress_q[finish_grant_ctx].finish_counter,
        has_desc: progress_q[finish_grant_ctx].finish_has_desc,
        ring: frame_q[finish_grant_ctx].ring,
        index: frame_q[finish_grant_ctx].index,
        length:
        (
        progress_q[finish_grant_ctx].finish_status == DESC_ST_OK
        ) ?
        frame_q[finish_grant_ctx].length
        : '0,
        status: progress_q[finish_grant_ctx].finish_status
      };
      finish_port = frame_q[finish_grant_ctx].port;
      finish_block = frame_q[finish_grant_ctx].block;
    end else begin
      finish_push_rec = '{
        func: intake_frame_q.func,
        counter: intake_disabled ? CNT_DROP_VF_DISABLED : CNT_DROP_OVERFLOW,
        has_desc: 1'b0,
        ring: '0,
        index: '0,
        length: '0,
        status: DESC_ST_OK
      };
      finish_port = intake_port_q;
      finish_block = intake_frame_q.block;
    end
  end

  // Blocks return at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmarx_port0_release_valid <= 1'b0;
      dmarx_port1_release_valid <= 1'b0;
      dmarx_port0_release_block <= '0;
      dmarx_port1_release_block <= '0;
    end else begin
      dmarx_port0_release_valid <= finish_push && !finish_port;
      dmarx_port1_release_valid <= finish_push && finish_port;
      if (finish_push && !finish_port) dmarx_port0_release_block <= finish_block;
      if (finish_push && finish_port) dmarx_port1_release_block <= finish_block;
    end
  end

  // Count events and descriptor reports leave through their own registers
  logic                                     finish_pop_valid;
  logic                                     finish_pop;
  logic        [$clog2(FINISH_DEPTH+1)-1:0] finish_count;
  finish_rec_t                              finish_pop_rec;

  hep_fifo #(
    .WIDTH($bits(finish_rec_t)),
    .DEPTH(FINISH_DEPTH)
  ) u_finish_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(finish_push),
    .push_ready_o(finish_push_ready),
    .push_data_i (finish_push_rec),
    .pop_valid_o (finish_pop_valid),
    .pop_ready_i (finish_pop),
    .pop_data_o  (finish_pop_rec),
    .count_o     (finish_count)
  );

  assign finish_pop = finish_pop_valid &&
                      (!dmarx_stats_count_valid || stats_dmarx_count_ready) &&
                      (!dmarx_qmgr_done_valid || qmgr_dmarx_done_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmarx_stats_count_valid <= 1'b0;
      dmarx_stats_count       <= '0;
      dmarx_qmgr_done_valid   <= 1'b0;
      dmarx_qmgr_done         <= '0;
    end else begin
      if (finish_pop) begin
        dmarx_stats_count_valid <= 1'b1;
        dmarx_stats_count       <= '{func: finish_pop_rec.func, counter: finish_pop_rec.counter};
      end else if (stats_dmarx_count_ready) begin
        dmarx_stats_count_valid <= 1'b0;
      end
      if (finish_pop && finish_pop_rec.has_desc) begin
        dmarx_qmgr_done_valid <= 1'b1;
        dmarx_qmgr_done <= '{
          ring: finish_pop_rec.ring,
          index: finish_pop_rec.index,
          length: 16'(finish_pop_rec.length),
          status: finish_pop_rec.status
        };
      end else if (qmgr_dmarx_done_ready) begin
        dmarx_qmgr_done_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Context state machines
  // ===========================================================================

  desc_rsp_t  desc_rsp;
  xlate_rsp_t xlate_rsp;

  assign desc_rsp  = qmgr_dmarx_desc_rsp;
  assign xlate_rsp = xlate_dmarx_rsp;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic       alloc_here;
    logic       desc_grant_here;
    logic       desc_rsp_here;
    logic       pin_grant_here;
    logic       prefetch_grant_here;
    logic       xlate_rsp_here;
    logic       release_here;
    logic       sched_pick_here;
    logic       sched_write_here;
    logic       accept_here;
    logic       sent_here;
    logic       finish_here;
    logic       quiesce;
    ctx_state_e state;

    assign state = progress_q[c].state;
    assign alloc_here = alloc && (alloc_ctx == CTX_W'(c));
    assign desc_grant_here = desc_load && (desc_grant_ctx == CTX_W'(c));
    assign desc_rsp_here       = qmgr_dmarx_desc_rsp_valid && (desc_rsp.ctx == XL_CTX_W'(c)) &&
                                 (state == CTX_DESC_WAIT);
    assign pin_grant_here = pin_load && (pin_grant_ctx == CTX_W'(c));
    assign prefetch_grant_here = prefetch_load && (prefetch_grant_ctx == CTX_W'(c));
    assign xlate_rsp_here      = xlate_dmarx_rsp_valid && (xlate_rsp.ctx == XL_CTX_W'(c)) &&
                                 (state == CTX_PIN_WAIT);
    assign release_here = release_grant_valid && (release_grant_ctx == CTX_W'(c));
    assign sched_pick_here = sched_pick && (sched_grant_ctx == CTX_W'(c));
    assign sched_write_here = sched_valid_s2 && (sched_ctx_s2 == CTX_W'(c));
    assign accept_here = req_accept && (issue_head_ctx == CTX_W'(c));
    assign sent_here = sent_valid && (sent_ctx == CTX_W'(c));
    assign finish_here = finish_from_ctx && (finish_grant_ctx == CTX_W'(c));
    assign quiesce = func_quiesce[frame_q[c].func];

    // Frame and descriptor fields
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        frame_q[c] <= '{
          func: intake_frame_q.func,
          local_queue: intake_frame_q.queue,
          port: intake_port_q,
          block: intake_frame_q.block,
          length: intake_frame_q.length,
          ring: '0,
          index: '0
        };
      end else if (desc_rsp_here) begin
        frame_q[c].ring  <= desc_rsp.ring;
        frame_q[c].index <= desc_rsp.index;
      end
    end

    hep_dma_rx_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .func               (frame_q[c].func),
      .frame_length       (frame_q[c].length),
      .quiesce            (quiesce),
      .alloc_here         (alloc_here),
      .desc_grant_here    (desc_grant_here),
      .desc_rsp_here      (desc_rsp_here),
      .desc_status        (desc_rsp.status),
      .desc_buffer        (desc_rsp.buffer),
      .desc_length        (desc_rsp.length),
      .pin_grant_here     (pin_grant_here),
      .prefetch_grant_here(prefetch_grant_here),
      .xlate_rsp_here     (xlate_rsp_here),
      .xlate_status       (xlate_rsp.status),
      .xlate_phys_page    (xlate_rsp.phys_addr[ADDR_W-1:PAGE_SHIFT]),
      .xlate_bytes_to_end (xlate_rsp.bytes_to_end),
      .xlate_handle       (xlate_rsp.handle),
      .release_here       (release_here),
      .sched_pick_here    (sched_pick_here),
      .sched_write_here   (sched_write_here),
      .sched_length       (sched_length_s2),
      .accept_here        (accept_here),
      .sent_here          (sent_here),
      .finish_here        (finish_here),
      .progress_q         (progress_q[c]),
      .iova_page_q        (iova_page_q[c]),
      .phys_page_q        (phys_page_q[c]),
      .prefetch_page_q    (prefetch_page_q[c])
    );
  end

  // ===========================================================================
  // Contexts held per function, quiesce and reset
  // ===========================================================================

  hep_func_hold #(
    .NUM_FUNC(NUM_FUNC),
    .FUNC_W  (FUNC_W),
    .COUNT_W (CAP_W)
  ) u_hold (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (intake_valid_q),
    .in_claim   (alloc),
    .in_func    (intake_frame_q.func),
    .out_valid  (finish_from_ctx),
    .out_func   (frame_q[finish_grant_ctx].func),
    .quiesce_req(cfg_func_ctrl.quiesce_req),
    .reset_req  (cfg_func_ctrl.reset_req),
    .held_q     (held_q),
    .quiesce_ack(dmarx_cfg_quiesce_ack),
    .reset_ack  (dmarx_cfg_reset_ack)
  );

endmodule
