// =============================================================================
// hep_dma_tx.sv : TX frame contexts and host reads
// =============================================================================

module hep_dma_tx
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter int unsigned CONTEXTS     = DMA_TX_CTX,
  parameter int unsigned ISSUE_DEPTH  = 8,
  parameter int unsigned FINISH_DEPTH = 4
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  func_ctrl_t                    cfg_func_ctrl,
  output logic           [NUM_FUNC-1:0] dmatx_cfg_quiesce_ack,
  output logic           [NUM_FUNC-1:0] dmatx_cfg_reset_ack,
  output logic                          dmatx_tlptx_req_valid,
  output egress_req_t                   dmatx_tlptx_req,
  input  logic                          tlptx_dmatx_req_ready,
  output logic                          dmatx_tlptx_data_valid,
  output egress_data_t                  dmatx_tlptx_data,
  input  logic                          tlptx_dmatx_data_ready,
  output logic                          dmatx_cpl_alloc_valid,
  output tag_alloc_req_t                dmatx_cpl_alloc,
  input  logic                          cpl_dmatx_alloc_ready,
  input  logic           [   TAG_W-1:0] cpl_dmatx_alloc_tag,
  input  logic                          cpl_dmatx_done_valid,
  input  read_done_t                    cpl_dmatx_done,
  output logic                          dmatx_cpl_rd_valid,
  output cpl_rd_req_t                   dmatx_cpl_rd,
  input  logic                          cpl_dmatx_rd_data_valid,
  input  logic           [  DATA_W-1:0] cpl_dmatx_rd_data,
  output logic                          dmatx_cpl_release_valid,
  output logic           [   TAG_W-1:0] dmatx_cpl_release_tag,
  output logic                          dmatx_cpl_reserve_valid,
  output logic           [CPL_LINE_W:0] dmatx_cpl_reserve_lines,
  input  logic                          cpl_dmatx_reserve_ready,
  output logic                          dmatx_cpl_unreserve_valid,
  output logic           [CPL_LINE_W:0] dmatx_cpl_unreserve_lines,
  output logic                          dmatx_xlate_req_valid,
  output xlate_req_t                    dmatx_xlate_req,
  input  logic                          xlate_dmatx_req_ready,
  input  logic                          xlate_dmatx_rsp_valid,
  input  xlate_rsp_t                    xlate_dmatx_rsp,
  output logic                          dmatx_xlate_release_valid,
  output pin_release_t                  dmatx_xlate_release,
  input  logic                          qmgr_dmatx_desc_valid,
  input  tx_desc_t                      qmgr_dmatx_desc,
  output logic                          dmatx_qmgr_desc_ready,
  output logic                          dmatx_qmgr_done_valid,
  output desc_done_t                    dmatx_qmgr_done,
  input  logic                          qmgr_dmatx_done_ready,
  output logic                          dmatx_port0_valid,
  output axis_beat_t                    dmatx_port0_beat,
  input  logic                          port0_dmatx_ready,
  output logic                          dmatx_port1_valid,
  output axis_beat_t                    dmatx_port1_beat,
  input  logic                          port1_dmatx_ready,
  output logic                          dmatx_stats_count_valid,
  output count_event_t                  dmatx_stats_count,
  input  logic                          stats_dmatx_count_ready,
  input  reg_req_t                      mmio_reg_req,
  input  logic                          mmio_reg_req_valid,
  output logic                          reg_mmio_rsp_valid,
  output reg_rsp_t                      reg_mmio_rsp
);

  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned ISSUE_W = $clog2(ISSUE_DEPTH + 1);
  localparam int unsigned PAGE_HI_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned HELD_W = $clog2(CONTEXTS + 1);
  localparam int unsigned FUNC_SPAN = 1 << FUNC_W;
  localparam logic [9:0] PORT_REGION = PF_DMA_TX_BASE[19:10];

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [NUM_FUNC-1:0] tx_port_q;
  logic [  FUNC_W-1:0] reg_func;
  logic                reg_hit;

  assign reg_func = mmio_reg_req.offset[9:3];
  assign reg_hit  = !mmio_reg_req.vf_bar && (mmio_reg_req.offset[19:10] == PORT_REGION) &&
                    (mmio_reg_req.offset[2:0] == 3'd0) && (reg_func < FUNC_W'(NUM_FUNC));

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_port_reg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_port_q[f] <= 1'b0;
      end else if (cfg_func_ctrl.reset_req[PF_FUNC]) begin
        tx_port_q[f] <= 1'b0;
      end else if (mmio_reg_req_valid && mmio_reg_req.write && reg_hit &&
                   mmio_reg_req.byte_enable[0] && reg_func == FUNC_W'(f)) begin
        tx_port_q[f] <= mmio_reg_req.wdata[0];
      end
    end
  end

  // Function state padded to the whole index range. An index above the last
  // VF then reads as a closed function rather than past the end.
  logic [FUNC_SPAN-1:0] func_open;
  logic [FUNC_SPAN-1:0] func_quiesce;
  logic [FUNC_SPAN-1:0] port_view;

  assign func_open = {
    {(FUNC_SPAN - NUM_FUNC) {1'b0}},
    cfg_func_ctrl.enable & cfg_func_ctrl.bus_master & ~cfg_func_ctrl.quiesce_req
  };
  assign func_quiesce = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, cfg_func_ctrl.quiesce_req};
  assign port_view = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, tx_port_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
      reg_mmio_rsp       <= '0;
    end else begin
      reg_mmio_rsp_valid <= mmio_reg_req_valid && !mmio_reg_req.write;
      if (mmio_reg_req_valid && !mmio_reg_req.write) begin
        reg_mmio_rsp.rdata <= reg_hit ? 64'(port_view[reg_func]) : '0;
      end
    end
  end

  // ===========================================================================
  // Context storage
  // ===========================================================================

  ctx_desc_t                     desc_q       [CONTEXTS];
  ctx_progress_t                 progress_q   [CONTEXTS];
  logic          [PAGE_HI_W-1:0] iova_page_q  [CONTEXTS];
  logic          [PAGE_HI_W-1:0] phys_page_q  [CONTEXTS];
  logic          [ CONTEXTS-1:0] older_q      [CONTEXTS];

  logic          [ CONTEXTS-1:0] ctx_free;
  logic          [ CONTEXTS-1:0] ctx_active;
  logic          [ CONTEXTS-1:0] want_pin;
  logic          [ CONTEXTS-1:0] want_release;
  logic          [ CONTEXTS-1:0] want_sched;
  logic          [ CONTEXTS-1:0] want_stream;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_want
    ctx_state_e state;

    assign state = progress_q[c].state;
    assign ctx_free[c] = (state == CTX_FREE);
    assign ctx_active[c] = (state != CTX_FREE);
    assign want_pin[c] = (state == CTX_PIN_REQ) && !progress_q[c].aborting;
    assign want_release[c] = (state == CTX_RELEASE);
    assign want_sched[c]   = (state == CTX_READ) && !progress_q[c].aborting &&
                             (progress_q[c].status == DESC_ST_OK) &&
                             !progress_q[c].sched_busy && (progress_q[c].page_left != '0);
    // Frames of one ring leave in admission order
    assign want_stream[c] = (state == CTX_READY) && (older_q[c] == '0);
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic                       admit_valid_q;
  tx_desc_t                   admit_desc_q;
  logic     [   CPL_LINE_W:0] admit_lines_q;
  logic                       admit_bad_q;
  logic                       admit_off_q;
  logic                       admit_take;
  logic                       admit_done;
  logic                       admit_reject;
  logic                       admit_alloc;
  logic     [      CTX_W-1:0] alloc_ctx;
  logic     [FRAME_LEN_W+1:0] desc_span;
  logic                       finish_from_admit;
  logic                       reserve_pending_q;

  assign admit_take = !admit_valid_q || admit_done;
  assign dmatx_qmgr_desc_ready = admit_take;

  // Lines spanned by the buffer, counted from its start rounded down to 64
  assign desc_span = (FRAME_LEN_W + 2)'(qmgr_dmatx_desc.buffer[5:0]) +
                     (FRAME_LEN_W + 2)'(qmgr_dmatx_desc.length) + (FRAME_LEN_W + 2)'(63);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_valid_q <= 1'b0;
    end else if (admit_take) begin
      admit_valid_q <= qmgr_dmatx_desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_take && qmgr_dmatx_desc_valid) begin
      admit_desc_q <= qmgr_dmatx_desc;
      admit_lines_q <= (CPL_LINE_W + 1)'(desc_span >> 6);
      admit_bad_q   <= (qmgr_dmatx_desc.length == '0) ||
                       (qmgr_dmatx_desc.length > 16'(MAX_FRAME_BYTES));
      admit_off_q <= !func_open[qmgr_dmatx_desc.func];
    end
  end

  always_comb begin
    alloc_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_free[c]) alloc_ctx = CTX_W'(c);
    end
  end

  // The reservation is asked for only with a context free, which stays free
  // until this stage takes it, so the request holds until granted.
  assign admit_reject = admit_valid_q && (admit_bad_q || admit_off_q);
  assign dmatx_cpl_reserve_valid = admit_valid_q && !admit_bad_q && !admit_off_q &&
                                   ((|ctx_free) || reserve_pending_q);
  assign dmatx_cpl_reserve_lines = admit_lines_q;
  assign admit_alloc = dmatx_cpl_reserve_valid && cpl_dmatx_reserve_ready;
  assign admit_done = admit_alloc || finish_from_admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_pending_q <= 1'b0;
    end else begin
      reserve_pending_q <= dmatx_cpl_reserve_valid && !cpl_dmatx_reserve_ready;
    end
  end

  // ===========================================================================
  // Translation requests and releases
  // ===========================================================================

  logic             pin_grant_valid;
  logic [CTX_W-1:0] pin_grant_ctx;
  logic             pin_load;

  assign pin_load = pin_grant_valid && (!dmatx_xlate_req_valid || xlate_dmatx_req_ready);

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmatx_xlate_req_valid <= 1'b0;
      dmatx_xlate_req       <= '0;
    end else if (pin_load) begin
      dmatx_xlate_req_valid <= 1'b1;
      dmatx_xlate_req <= '{
        ctx: XL_CTX_W'(pin_grant_ctx),
        func: desc_q[pin_grant_ctx].func,
        iova: {iova_page_q[pin_grant_ctx], progress_q[pin_grant_ctx].offset},
        access : ACCESS_READ,
        pin: 1'b1
      };
    end else if (xlate_dmatx_req_ready) begin
      dmatx_xlate_req_valid <= 1'b0;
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
      dmatx_xlate_release_valid <= 1'b0;
      dmatx_xlate_release       <= '0;
    end else begin
      dmatx_xlate_release_valid <= release_grant_valid;
      if (release_grant_valid) begin
        dmatx_xlate_release <= '{
          ctx: XL_CTX_W'(release_grant_ctx),
          handle: progress_q[release_grant_ctx].handle
        };
      end
    end
  end

  // ===========================================================================
  // Read scheduling
  // ===========================================================================

  // S0 picks a context, S1 sizes its next read, then the read waits in the
  // tag request register until the tracker grants a tag.
  logic                    sched_grant_valid;
  logic [       CTX_W-1:0] sched_grant_ctx;
  logic                    sched_pick;
  logic                    sched_valid_s1;
  logic [       CTX_W-1:0] sched_ctx_s1;
  logic [             9:0] mrrs_bytes;
  logic [             9:0] chunk_s1;
  logic [             9:0] length_s1;
  logic [READ_LINES_W-1:0] lines_s1;
  logic                    alloc_load;
  logic                    alloc_grant;
  logic [       CTX_W-1:0] alloc_ctx_q;
  logic [      ADDR_W-1:0] alloc_addr_q;
  logic [             9:0] alloc_length_q;
  logic [     ISSUE_W-1:0] issue_count;
  logic                    issue_push_ready;

  always_comb begin
    case (cfg_func_ctrl.mrrs)
      MRRS_128: mrrs_bytes = 10'd128;
      MRRS_256: mrrs_bytes = 10'd256;
      default:  mrrs_bytes = 10'd512;
    endcase
  end

  assign alloc_grant = dmatx_cpl_alloc_valid && cpl_dmatx_alloc_ready;
  // The read in the tag register and the one loaded both need a queue slot
  assign alloc_load  = sched_valid_s1 && (!dmatx_cpl_alloc_valid || alloc_grant) &&
                       (32'(issue_count) + 32'(dmatx_cpl_alloc_valid) < ISSUE_DEPTH);
  assign sched_pick = sched_grant_valid && (!sched_valid_s1 || alloc_load);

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

  // Reads end at the next naturally aligned MRRS boundary, and so inside 4 KB
  assign chunk_s1 = mrrs_bytes - (10'(progress_q[sched_ctx_s1].offset) & (mrrs_bytes - 10'd1));
  assign length_s1 = (FRAME_LEN_W'(chunk_s1) < progress_q[sched_ctx_s1].page_left) ?
                     chunk_s1 : 10'(progress_q[sched_ctx_s1].page_left);
  assign lines_s1  = READ_LINES_W'((10'(progress_q[sched_ctx_s1].offset[5:0]) + length_s1 +
                                    10'd63) >> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_s1        <= 1'b0;
      dmatx_cpl_alloc_valid <= 1'b0;
    end else begin
      if (sched_pick) begin
        sched_valid_s1 <= 1'b1;
      end else if (alloc_load) begin
        sched_valid_s1 <= 1'b0;
      end
      if (alloc_load) begin
        dmatx_cpl_alloc_valid <= 1'b1;
      end else if (alloc_grant) begin
        dmatx_cpl_alloc_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_pick) begin
      sched_ctx_s1 <= sched_grant_ctx;
    end
    if (alloc_load) begin
      alloc_ctx_q     <= sched_ctx_s1;
      alloc_addr_q    <= {phys_page_q[sched_ctx_s1], progress_q[sched_ctx_s1].offset};
      alloc_length_q  <= length_s1;
      dmatx_cpl_alloc <= '{func: desc_q[sched_ctx_s1].func, lines: lines_s1, reserved: 1'b1};
    end
  end

  // Read requests to egress after the tag grant
  egress_req_t             issue_push_req;
  logic        [CTX_W-1:0] issue_head_ctx;
  logic                    req_accept;

  assign issue_push_req = '{
      kind: EG_MEM_RD,
      func: desc_q[alloc_ctx_q].func,
      tag: cpl_dmatx_alloc_tag,
      addr: alloc_addr_q,
      byte_count: BYTE_COUNT_W'(alloc_length_q),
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
    .push_valid_i(alloc_grant),
    .push_ready_o(issue_push_ready),
    .push_data_i ({issue_push_req, alloc_ctx_q}),
    .pop_valid_o (dmatx_tlptx_req_valid),
    .pop_ready_i (tlptx_dmatx_req_ready),
    .pop_data_o  ({dmatx_tlptx_req, issue_head_ctx}),
    .count_o     (issue_count)
  );

  assign req_accept             = dmatx_tlptx_req_valid && tlptx_dmatx_req_ready;
  assign dmatx_tlptx_data_valid = 1'b0;
  assign dmatx_tlptx_data       = '0;

  // ===========================================================================
  // Tags
  // ===========================================================================

  logic [      CTX_W-1:0] tag_ctx_q   [NUM_TAGS];
  logic [TAG_INDEX_W-1:0] tag_next_q  [NUM_TAGS];
  logic [            9:0] tag_length_q[NUM_TAGS];
  logic [TAG_INDEX_W-1:0] grant_tag;
  logic [TAG_INDEX_W-1:0] done_tag;
  logic [      CTX_W-1:0] done_ctx;
  logic                   done_error;

  assign grant_tag  = cpl_dmatx_alloc_tag[TAG_INDEX_W-1:0];
  assign done_tag   = cpl_dmatx_done.tag[TAG_INDEX_W-1:0];
  assign done_ctx   = tag_ctx_q[done_tag];
  assign done_error = (cpl_dmatx_done.status != RD_OK);

  always_ff @(posedge clk) begin
    if (alloc_grant) begin
      tag_ctx_q[grant_tag]    <= alloc_ctx_q;
      tag_length_q[grant_tag] <= alloc_length_q;
      if (progress_q[alloc_ctx_q].tags != '0) begin
        tag_next_q[progress_q[alloc_ctx_q].last_tag] <= grant_tag;
      end
    end
  end

  // ===========================================================================
  // Frame assembly
  // ===========================================================================

  logic                   stream_grant_valid;
  logic [      CTX_W-1:0] stream_grant_ctx;
  logic                   stream_start;
  logic                   stream_ready;
  logic                   end_valid;
  logic [      CTX_W-1:0] end_ctx;
  logic                   end_ready;
  logic [TAG_INDEX_W-1:0] chain_tag;

  assign stream_start = stream_grant_valid && stream_ready;

  hep_rr_arbiter #(
    .COUNT(CONTEXTS)
  ) u_stream_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (want_stream),
    .advance    (stream_start),
    .grant_valid(stream_grant_valid),
    .grant_index(stream_grant_ctx)
  );

  hep_dma_tx_stream #(
    .CONTEXTS(CONTEXTS)
  ) u_stream (
    .clk                (clk),
    .rst_n              (rst_n),
    .start_valid        (stream_grant_valid),
    .start_ready        (stream_ready),
    .start_ctx          (stream_grant_ctx),
    .start_first_tag    (progress_q[stream_grant_ctx].first_tag),
    .start_tags         (progress_q[stream_grant_ctx].tags),
    .start_port         (desc_q[stream_grant_ctx].port),
    .start_error        (progress_q[stream_grant_ctx].status != DESC_ST_OK),
    .start_lines_left   (progress_q[stream_grant_ctx].lines_left),
    .chain_tag          (chain_tag),
    .chain_next         (tag_next_q[chain_tag]),
    .chain_length       (tag_length_q[chain_tag]),
    .end_valid          (end_valid),
    .end_ctx            (end_ctx),
    .end_ready          (end_ready),
    .cpl_rd_valid       (dmatx_cpl_rd_valid),
    .cpl_rd             (dmatx_cpl_rd),
    .cpl_rd_data_valid  (cpl_dmatx_rd_data_valid),
    .cpl_rd_data        (cpl_dmatx_rd_data),
    .cpl_release_valid  (dmatx_cpl_release_valid),
    .cpl_release_tag    (dmatx_cpl_release_tag),
    .cpl_unreserve_valid(dmatx_cpl_unreserve_valid),
    .cpl_unreserve_lines(dmatx_cpl_unreserve_lines),
    .port0_valid        (dmatx_port0_valid),
    .port0_beat         (dmatx_port0_beat),
    .port0_ready        (port0_dmatx_ready),
    .port1_valid        (dmatx_port1_valid),
    .port1_beat         (dmatx_port1_beat),
    .port1_ready        (port1_dmatx_ready)
  );

  // ===========================================================================
  // Descriptor outcomes
  // ===========================================================================

  logic                                     finish_push_ready;
  logic                                     finish_push;
  finish_rec_t                              finish_push_rec;
  logic                                     finish_pop_valid;
  logic                                     finish_pop;
  finish_rec_t                              finish_pop_rec;
  logic        [$clog2(FINISH_DEPTH+1)-1:0] finish_count;

  // Frame ends first, rejected descriptors when no frame ends
  assign end_ready         = finish_push_ready;
  assign finish_from_admit = admit_reject && !end_valid && finish_push_ready;
  assign finish_push       = end_valid || finish_from_admit;

  always_comb begin
    if (end_valid) begin
      finish_push_rec = '{
        func: desc_q[end_ctx].func,
        count: !progress_q[end_ctx].aborting,
        counter: (progress_q[end_ctx].status == DESC_ST_OK) ? CNT_TX_SENT : CNT_TX_ERROR,
        ring: desc_q[end_ctx].ring,
        index: desc_q[end_ctx].index,
        length: (progress_q[end_ctx].status == DESC_ST_OK) ? desc_q[end_ctx].length : '0,
        status: progress_q[end_ctx].status
      };
    end else begin
      finish_push_rec = '{
        func: admit_desc_q.func,
        count: !func_quiesce[admit_desc_q.func],
        counter: CNT_TX_ERROR,
        ring: admit_desc_q.ring,
        index: admit_desc_q.index,
        length: '0,
        status: admit_bad_q ? DESC_ST_BAD_LENGTH : DESC_ST_XLATE
      };
    end
  end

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
                      (!dmatx_stats_count_valid || stats_dmatx_count_ready) &&
                      (!dmatx_qmgr_done_valid || qmgr_dmatx_done_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmatx_stats_count_valid <= 1'b0;
      dmatx_stats_count       <= '0;
      dmatx_qmgr_done_valid   <= 1'b0;
      dmatx_qmgr_done         <= '0;
    end else begin
      // A frame cut short by a reset of its function is not counted
      if (finish_pop && finish_pop_rec.count) begin
        dmatx_stats_count_valid <= 1'b1;
        dmatx_stats_count       <= '{func: finish_pop_rec.func, counter: finish_pop_rec.counter};
      end else if (stats_dmatx_count_ready) begin
        dmatx_stats_count_valid <= 1'b0;
      end
      if (finish_pop) begin
        dmatx_qmgr_done_valid <= 1'b1;
        dmatx_qmgr_done <= '{
          ring: finish_pop_rec.ring,
          index: finish_pop_rec.index,
          length: 16'(finish_pop_rec.length),
          status: finish_pop_rec.status
        };
      end else if (qmgr_dmatx_done_ready) begin
        dmatx_qmgr_done_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Context state machines
  // ===========================================================================

  xlate_rsp_t xlate_rsp;
  tx_desc_t   admit_desc;

  assign xlate_rsp  = xlate_dmatx_rsp;
  assign admit_desc = admit_desc_q;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic       alloc_here;
    logic       pin_grant_here;
    logic       xlate_rsp_here;
    logic       release_here;
    logic       sched_pick_here;
    logic       load_here;
    logic       grant_here;
    logic       accept_here;
    logic       done_here;
    logic       stream_here;
    logic       end_here;
    logic       quiesce;
    ctx_state_e state;

    assign state = progress_q[c].state;
    assign alloc_here = admit_alloc && (alloc_ctx == CTX_W'(c));
    assign pin_grant_here = pin_load && (pin_grant_ctx == CTX_W'(c));
    assign xlate_rsp_here  = xlate_dmatx_rsp_valid && (xlate_rsp.ctx == XL_CTX_W'(c)) &&
                             (state == CTX_PIN_WAIT);
    assign release_here = release_grant_valid && (release_grant_ctx == CTX_W'(c));
    assign sched_pick_here = sched_pick && (sched_grant_ctx == CTX_W'(c));
    assign load_here = alloc_load && (sched_ctx_s1 == CTX_W'(c));
    assign grant_here = alloc_grant && (alloc_ctx_q == CTX_W'(c));
    assign accept_here = req_accept && (issue_head_ctx == CTX_W'(c));
    assign done_here = cpl_dmatx_done_valid && (done_ctx == CTX_W'(c));
    assign stream_here = stream_start && (stream_grant_ctx == CTX_W'(c));
    assign end_here = end_valid && (end_ctx == CTX_W'(c));
    assign quiesce = func_quiesce[desc_q[c].func];

    // Descriptor fields
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        desc_q[c] <= '{
          func: admit_desc.func,
          ring: admit_desc.ring,
          index: admit_desc.index,
          length: FRAME_LEN_W'(admit_desc.length),
          port: port_view[admit_desc.func]
        };
      end
    end

    // Older contexts of the same ring, cleared as they end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[c] <= '0;
      end else if (alloc_here) begin
        for (int k = 0; k < CONTEXTS; k++) begin
          older_q[c][k] <= ctx_active[k] && !(end_valid && end_ctx == CTX_W'(k)) &&
                           (desc_q[k].ring == admit_desc.ring);
        end
      end else if (end_valid) begin
        older_q[c][end_ctx] <= 1'b0;
      end
    end

    hep_dma_tx_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .quiesce           (quiesce),
      .alloc_here        (alloc_here),
      .admit_func        (admit_desc.func),
      .admit_buffer      (admit_desc.buffer),
      .admit_length      (FRAME_LEN_W'(admit_desc.length)),
      .admit_lines       (admit_lines_q),
      .pin_grant_here    (pin_grant_here),
      .xlate_rsp_here    (xlate_rsp_here),
      .xlate_status      (xlate_rsp.status),
      .xlate_phys_page   (xlate_rsp.phys_addr[ADDR_W-1:PAGE_SHIFT]),
      .xlate_bytes_to_end(xlate_rsp.bytes_to_end),
      .xlate_handle      (xlate_rsp.handle),
      .release_here      (release_here),
      .sched_pick_here   (sched_pick_here),
      .load_here         (load_here),
      .read_length       (length_s1),
      .read_lines        (lines_s1),
      .grant_here        (grant_here),
      .grant_tag         (grant_tag),
      .accept_here       (accept_here),
      .done_here         (done_here),
      .done_error        (done_error),
      .stream_here       (stream_here),
      .end_here          (end_here),
      .progress_q        (progress_q[c]),
      .iova_page_q       (iova_page_q[c]),
      .phys_page_q       (phys_page_q[c])
    );

  end

  // ===========================================================================
  // Contexts held per function, quiesce and reset
  // ===========================================================================

  hep_func_hold #(
    .NUM_FUNC(NUM_FUNC),
    .FUNC_W  (FUNC_W),
    .COUNT_W (HELD_W)
  ) u_hold (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (admit_valid_q),
    .in_claim   (admit_alloc),
    .in_func    (admit_desc_q.func),
    .out_valid  (end_valid),
    .out_func   (desc_q[end_ctx].func),
    .quiesce_req(cfg_func_ctrl.quiesce_req),
    .reset_req  (cfg_func_ctrl.reset_req),
    .held_q     (),
    .quiesce_ack(dmatx_cfg_quiesce_ack),
    .reset_ack  (dmatx_cfg_reset_ack)
  );

endmodule
