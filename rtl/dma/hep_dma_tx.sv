// =============================================================================
// hep_dma_tx.sv : TX frame contexts and host reads
// =============================================================================

module hep_dma_tx
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter int unsigned CONTEXTS     = DMA_TX_CTX,
  parameter int unsigned CHUNKS       = FBUF_CHUNKS,
  parameter int unsigned RINGS        = 1 << RING_W,
  parameter int unsigned PIN_IDS      = XL_TX_PIN_IDS,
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
  output logic           [NUM_FUNC-1:0] dmatx_qmgr_func_hold,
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
  localparam int unsigned HELD_W = $clog2(TX_PORTS * CHUNKS + 1);
  localparam int unsigned FUNC_SPAN = 1 << FUNC_W;
  localparam logic [9:0] PORT_REGION = PF_DMA_TX_BASE[19:10];

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [NUM_FUNC-1:0] tx_port_q;
  logic                req_valid_q;
  logic                req_write_q;
  logic                req_vf_bar_q;
  logic [        19:0] req_offset_q;
  logic                req_enable_q;
  logic                req_data_q;
  logic                pf_reset_q;
  logic [  FUNC_W-1:0] reg_func;
  logic                reg_hit;

  // The request and the PF reset are registered before the decode, because
  // hold repair pads every input path and the decode into 65 registers no
  // longer fits in the rest of the input budget. TX_PORT therefore acts one
  // cycle late, and a write in the cycle of a PF reset is still dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q    <= 1'b0;
      req_write_q    <= 1'b0;
      req_vf_bar_q   <= 1'b0;
      req_offset_q   <= '0;
      req_enable_q   <= 1'b0;
      req_data_q     <= 1'b0;
      pf_reset_q     <= 1'b0;
    end else begin
      req_valid_q    <= mmio_reg_req_valid;
      req_write_q    <= mmio_reg_req.write;
      req_vf_bar_q   <= mmio_reg_req.vf_bar;
      req_offset_q   <= mmio_reg_req.offset;
      req_enable_q   <= mmio_reg_req.byte_enable[0];
      req_data_q     <= mmio_reg_req.wdata[0];
      pf_reset_q     <= cfg_func_ctrl.reset_req[PF_FUNC];
    end
  end

  assign reg_func = req_offset_q[9:3];
  assign reg_hit  = !req_vf_bar_q && (req_offset_q[19:10] == PORT_REGION) &&
                    (req_offset_q[2:0] == 3'd0) && (reg_func < FUNC_W'(NUM_FUNC));

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_port_reg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_port_q[f] <= 1'b0;
      end else if (pf_reset_q) begin
        tx_port_q[f] <= 1'b0;
      end else if (req_valid_q && req_write_q && reg_hit &&
                   req_enable_q && reg_func == FUNC_W'(f)) begin
        tx_port_q[f] <= req_data_q;
      end
    end
  end

  // Function state padded to the whole index range. An index above the last
  // VF then reads as a closed function rather than past the end.
  logic [FUNC_SPAN-1:0] func_open;
  logic [FUNC_SPAN-1:0] func_quiesce;
  logic [FUNC_SPAN-1:0] port_view;
  logic [ NUM_FUNC-1:0] func_enable_q;
  logic [ NUM_FUNC-1:0] func_quiesce_q;
  logic [FUNC_SPAN-1:0] func_halt;
  logic [ NUM_FUNC-1:0] func_halt_q;
  mrrs_e                mrrs_q;

  // Registered at the unit's boundary for timing, each input bit into a flop
  // of its own. Where several inputs met in one gate before the flop, hold
  // repair padded each of them and the gate's output as well, and the path
  // missed setup. A descriptor admitted in the cycle a quiesce rises was
  // already waiting, which holds off the acknowledge until its context ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_enable_q  <= '0;
      func_quiesce_q <= '0;
      func_halt_q    <= '0;
      mrrs_q         <= MRRS_128;
    end else begin
      func_enable_q  <= cfg_func_ctrl.enable;
      func_quiesce_q <= cfg_func_ctrl.quiesce_req;
      func_halt_q    <= ~cfg_func_ctrl.bus_master;
      mrrs_q         <= cfg_func_ctrl.mrrs;
    end
  end

  assign func_open    = {{(FUNC_SPAN - NUM_FUNC) {1'b0}},
                         func_enable_q & ~func_halt_q & ~func_quiesce_q};
  assign func_quiesce = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, func_quiesce_q};
  assign func_halt    = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, func_halt_q};
  assign port_view    = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, tx_port_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
      reg_mmio_rsp       <= '0;
    end else begin
      reg_mmio_rsp_valid <= req_valid_q && !req_write_q;
      if (req_valid_q && !req_write_q) begin
        reg_mmio_rsp.rdata <= reg_hit ? 64'(port_view[reg_func]) : '0;
      end
    end
  end

  // ===========================================================================
  // Context arrays
  // ===========================================================================

  ctx_desc_t                            desc_q             [CONTEXTS];
  ctx_progress_t                        progress_q         [CONTEXTS];
  logic          [          ADDR_W-1:0] look_iova          [CONTEXTS];
  logic          [          ADDR_W-1:0] prefetch_iova      [CONTEXTS];
  logic          [        CONTEXTS-1:0] want_prefetch;
  logic                                 prefetch_load;
  logic          [           CTX_W-1:0] prefetch_grant_ctx;
  logic          [ ADDR_W-1:PAGE_SHIFT] phys_page_q        [CONTEXTS];
  logic          [       PIN_SLOTS-1:0] want_release       [CONTEXTS];
  pin_handle_t                          slot_handle_q      [CONTEXTS] [PIN_SLOTS];
  logic          [        XL_CTX_W-1:0] slot_pin_q         [CONTEXTS] [PIN_SLOTS];
  logic          [        CONTEXTS-1:0] ctx_ready;
  logic          [        CONTEXTS-1:0] ctx_port;

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic          [        CONTEXTS-1:0] ctx_free;
  logic                                 admit_alloc;
  logic          [           CTX_W-1:0] alloc_ctx;
  tx_desc_t                             alloc_desc;
  logic          [         CHUNK_W-1:0] alloc_record;
  logic          [                 9:0] alloc_mrrs;
  logic                                 alloc_port;
  logic                                 reject_valid;
  logic          [          FUNC_W-1:0] reject_func;
  logic          [          RING_W-1:0] reject_ring;
  logic          [    RING_INDEX_W-1:0] reject_index;
  logic                                 reject_bad;
  logic                                 reject_take;
  logic          [        NUM_FUNC-1:0] func_waiting;
  logic          [   CHUNK_COUNT_W-1:0] free_count         [TX_PORTS];
  logic          [        TX_PORTS-1:0] reserve_valid;
  logic          [   CHUNK_COUNT_W-1:0] reserve_count;
  logic          [        TX_PORTS-1:0] take_valid;
  logic          [         CHUNK_W-1:0] take_chunk         [TX_PORTS];
  logic                                 map_write_valid;
  logic          [CTX_W+MAP_WORD_W-1:0] map_write_addr;
  map_word_t                            map_write_word;
  logic          [        TX_PORTS-1:0] link_valid;
  logic          [         CHUNK_W-1:0] link_from;
  logic          [         CHUNK_W-1:0] link_to;
  logic                                 build_done;
  logic          [           CTX_W-1:0] build_ctx;
  logic          [        TX_PORTS-1:0] handover_valid;
  logic          [        CONTEXTS-1:0] handover_onehot    [TX_PORTS];

  // Ring counts for the ring cap
  logic [1:0][       RING_W-1:0] query_ring [TX_PORTS];
  logic [1:0][CHUNK_COUNT_W-1:0] query_held [TX_PORTS];
  logic [1:0]                    query_whole[TX_PORTS];
  logic [1:0]                    query_few  [TX_PORTS];

  hep_dma_tx_admit #(
    .CONTEXTS(CONTEXTS),
    .RINGS   (RINGS)
  ) u_admit (
    .clk            (clk),
    .rst_n          (rst_n),
    .func_open      (func_open),
    .func_quiesce   (func_quiesce),
    .port_view      (port_view),
    .mrrs           (mrrs_q),
    .desc_valid     (qmgr_dmatx_desc_valid),
    .desc           (qmgr_dmatx_desc),
    .desc_ready     (dmatx_qmgr_desc_ready),
    .func_hold      (dmatx_qmgr_func_hold),
    .func_waiting   (func_waiting),
    .free_count     (free_count),
    .reserve_valid  (reserve_valid),
    .reserve_count  (reserve_count),
    .take_valid     (take_valid),
    .take_chunk     (take_chunk),
    .map_write_valid(map_write_valid),
    .map_write_addr (map_write_addr),
    .map_write_word (map_write_word),
    .link_valid     (link_valid),
    .link_from      (link_from),
    .link_to        (link_to),
    .build_done     (build_done),
    .build_ctx      (build_ctx),
    .query_ring     (query_ring),
    .query_held     (query_held),
    .query_whole    (query_whole),
    .query_few      (query_few),
    .ctx_free       (ctx_free),
    .alloc_valid    (admit_alloc),
    .alloc_ctx      (alloc_ctx),
    .alloc_port     (alloc_port),
    .alloc_desc     (alloc_desc),
    .alloc_record   (alloc_record),
    .alloc_mrrs     (alloc_mrrs),
    .reject_valid   (reject_valid),
    .reject_func    (reject_func),
    .reject_ring    (reject_ring),
    .reject_index   (reject_index),
    .reject_bad     (reject_bad),
    .reject_take    (reject_take),
    .ctx_end_valid  (handover_valid)
  );

  // The admitted frame reaches its context and its port's records one cycle
  // later, so the intake's select does not drive the 64 contexts directly.
  // The context stays marked taken in between.
  logic                   alloc_pending_q;
  logic     [  CTX_W-1:0] alloc_ctx_q;
  tx_desc_t               alloc_desc_q;
  logic     [CHUNK_W-1:0] alloc_record_q;
  logic     [        9:0] alloc_mrrs_q;
  logic                   alloc_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pending_q <= 1'b0;
    end else begin
      alloc_pending_q <= admit_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_alloc) begin
      alloc_ctx_q    <= alloc_ctx;
      alloc_desc_q   <= alloc_desc;
      alloc_record_q <= alloc_record;
      alloc_mrrs_q   <= alloc_mrrs;
      alloc_port_q   <= alloc_port;
    end
  end

  // ===========================================================================
  // Contexts
  // ===========================================================================

  logic                          pin_load;
  logic       [       CTX_W-1:0] pin_grant_ctx;
  logic                          xlate_rsp_valid;
  logic       [       CTX_W-1:0] xlate_rsp_ctx;
  logic                          release_valid;
  logic       [       CTX_W-1:0] release_ctx;
  logic       [  PIN_SLOT_W-1:0] release_slot;
  logic                          sched_pick;
  logic       [       CTX_W-1:0] sched_grant_ctx;
  logic                          alloc_load;
  logic                          sched_cancel;
  logic       [       CTX_W-1:0] sched_ctx_s1;
  logic       [             9:0] length_s1;
  logic       [READ_LINES_W-1:0] lines_s1;
  logic                          alloc_grant;
  logic                          done_valid;
  logic       [       CTX_W-1:0] done_ctx;
  logic       [  PIN_SLOT_W-1:0] done_slot;
  logic                          done_error;
  logic                          done_withdrawn;
  logic       [    TX_PORTS-1:0] stored_valid;
  logic       [       CTX_W-1:0] stored_ctx         [TX_PORTS];

  logic                          xlate_rsp_in_valid;
  xlate_rsp_t                    xlate_rsp;
  logic                          done_in_valid;
  logic       [ TAG_INDEX_W-1:0] done_in_tag;
  read_status_e                  done_in_status;

  // Done reports are registered at the unit's boundary for timing, the tag
  // and status without an enable. The valid in the write enable of the done
  // queue, and the tag through the tag table into a context's progress, did
  // not fit behind the hold padding of an input. The move takes the
  // registered done past its empty queue, so it loses no cycle to the flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_in_valid <= 1'b0;
    end else begin
      done_in_valid <= cpl_dmatx_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    done_in_tag    <= cpl_dmatx_done.tag[TAG_INDEX_W-1:0];
    done_in_status <= cpl_dmatx_done.status;
  end

  // Translation answers are registered at the unit's boundary for timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlate_rsp_in_valid <= 1'b0;
    end else begin
      xlate_rsp_in_valid <= xlate_dmatx_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xlate_dmatx_rsp_valid) begin
      xlate_rsp <= xlate_dmatx_rsp;
    end
  end

  // The answer is registered once more in a copy for each group of eight
  // contexts, loaded only for its group, so that no single flop drives the
  // lookup state of all 64 contexts
  localparam int unsigned RSP_GROUP = (CONTEXTS < 8) ? CONTEXTS : 8;
  localparam int unsigned RSP_GROUPS = CONTEXTS / RSP_GROUP;

  typedef struct packed {
    xlate_status_e              status;
    logic [ADDR_W-1:PAGE_SHIFT] phys_page;
    logic [30:0]                bytes_to_end;
    pin_handle_t                handle;
    logic [XL_CTX_W-1:0]        pin;
  } rsp_copy_t;

  rsp_copy_t                 rsp_copy_q[RSP_GROUPS];
  logic      [RSP_GROUP-1:0] rsp_here_q[RSP_GROUPS];

  for (genvar g = 0; g < RSP_GROUPS; g++) begin : g_rsp_copy
    logic group_hit;

    assign group_hit = xlate_rsp_valid && (32'(xlate_rsp_ctx) / RSP_GROUP == g);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_here_q[g] <= '0;
      end else begin
        rsp_here_q[g] <= group_hit ? RSP_GROUP'(1) << (32'(xlate_rsp_ctx) % RSP_GROUP) : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (group_hit) begin
        rsp_copy_q[g] <= '{
          status: xlate_rsp.status,
          phys_page: xlate_rsp.phys_addr[ADDR_W-1:PAGE_SHIFT],
          bytes_to_end: xlate_rsp.bytes_to_end,
          handle: xlate_rsp.handle,
          pin: xlate_rsp.ctx
        };
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic alloc_here;
    logic stored_here;
    logic handover_here;

    assign ctx_free[c] = (progress_q[c].state == CTX_FREE) && !alloc_here;
    assign ctx_port[c] = desc_q[c].port;
    assign ctx_ready[c] = (progress_q[c].state == CTX_READY);
    assign alloc_here = alloc_pending_q && (alloc_ctx_q == CTX_W'(c));
    assign stored_here    = (stored_valid[0] && stored_ctx[0] == CTX_W'(c)) ||
                            (stored_valid[1] && stored_ctx[1] == CTX_W'(c));
    assign handover_here  = handover_onehot[0][c] || handover_onehot[1][c];

    // Descriptor fields
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        desc_q[c] <= '{
          func: alloc_desc_q.func,
          ring: alloc_desc_q.ring,
          index: alloc_desc_q.index,
          length: FRAME_LEN_W'(alloc_desc_q.length),
          port: alloc_port_q,
          mrrs: alloc_mrrs_q,
          line_offset: alloc_desc_q.buffer[5:0],
          record: alloc_record_q
        };
      end
    end

    hep_dma_tx_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .quiesce           (func_quiesce[desc_q[c].func]),
      .halt              (func_halt[desc_q[c].func]),
      .alloc_here        (alloc_here),
      .admit_pf          (alloc_desc_q.func == FUNC_W'(PF_FUNC)),
      .admit_buffer      (alloc_desc_q.buffer),
      .admit_length      (FRAME_LEN_W'(alloc_desc_q.length)),
      .build_done_here   (build_done && (build_ctx == CTX_W'(c))),
      .pin_grant_here    (pin_load && (pin_grant_ctx == CTX_W'(c))),
      .prefetch_here     (prefetch_load && (prefetch_grant_ctx == CTX_W'(c))),
      .xlate_rsp_here    (rsp_here_q[c/RSP_GROUP][c%RSP_GROUP]),
      .xlate_status      (rsp_copy_q[c/RSP_GROUP].status),
      .xlate_phys_page   (rsp_copy_q[c/RSP_GROUP].phys_page),
      .xlate_bytes_to_end(rsp_copy_q[c/RSP_GROUP].bytes_to_end),
      .xlate_handle      (rsp_copy_q[c/RSP_GROUP].handle),
      .xlate_pin         (rsp_copy_q[c/RSP_GROUP].pin),
      .release_here      (release_valid && (release_ctx == CTX_W'(c))),
      .release_slot      (release_slot),
      .sched_pick_here   (sched_pick && (sched_grant_ctx == CTX_W'(c))),
      .load_here         (alloc_load && (sched_ctx_s1 == CTX_W'(c))),
      .cancel_here       (sched_cancel && (sched_ctx_s1 == CTX_W'(c))),
      .read_length       (length_s1),
      .read_lines        (lines_s1),
      .done_here         (done_valid && (done_ctx == CTX_W'(c))),
      .done_slot         (done_slot),
      .done_error        (done_error),
      .done_withdrawn    (done_withdrawn),
      .stored_here       (stored_here),
      .handover_here     (handover_here),
      .progress_q        (progress_q[c]),
      .look_iova         (look_iova[c]),
      .want_prefetch     (want_prefetch[c]),
      .prefetch_iova     (prefetch_iova[c]),
      .phys_page_q       (phys_page_q[c]),
      .want_release      (want_release[c]),
      .slot_handle_q     (slot_handle_q[c]),
      .slot_pin_q        (slot_pin_q[c])
    );
  end

  // ===========================================================================
  // Pins, reads and tags
  // ===========================================================================

  logic                    issue_push_ready;
  logic [ TAG_INDEX_W-1:0] move_tag;
  logic [       CTX_W-1:0] move_ctx;
  logic                    move_port;
  logic [ SPAN_LINE_W-1:0] move_span_line;
  logic [READ_LINES_W-1:0] move_lines;

  assign dmatx_tlptx_data_valid = 1'b0;
  assign dmatx_tlptx_data       = '0;

  hep_dma_tx_read #(
    .CONTEXTS   (CONTEXTS),
    .PIN_IDS    (PIN_IDS),
    .ISSUE_DEPTH(ISSUE_DEPTH)
  ) u_read (
    .clk                (clk),
    .rst_n              (rst_n),
    .desc_q             (desc_q),
    .progress_q         (progress_q),
    .look_iova          (look_iova),
    .prefetch_iova      (prefetch_iova),
    .want_prefetch      (want_prefetch),
    .phys_page_q        (phys_page_q),
    .want_release       (want_release),
    .slot_handle_q      (slot_handle_q),
    .slot_pin_q         (slot_pin_q),
    .pin_load           (pin_load),
    .pin_grant_ctx      (pin_grant_ctx),
    .prefetch_load      (prefetch_load),
    .prefetch_grant_ctx (prefetch_grant_ctx),
    .xlate_rsp_valid    (xlate_rsp_valid),
    .xlate_rsp_ctx      (xlate_rsp_ctx),
    .release_valid      (release_valid),
    .release_ctx        (release_ctx),
    .release_slot       (release_slot),
    .sched_pick         (sched_pick),
    .sched_grant_ctx    (sched_grant_ctx),
    .alloc_load         (alloc_load),
    .sched_cancel       (sched_cancel),
    .sched_ctx_s1       (sched_ctx_s1),
    .length_s1          (length_s1),
    .lines_s1           (lines_s1),
    .alloc_grant        (alloc_grant),
    .done_valid         (done_valid),
    .done_ctx           (done_ctx),
    .done_slot          (done_slot),
    .done_error         (done_error),
    .done_withdrawn     (done_withdrawn),
    .share_release_valid(dmatx_cpl_release_valid),
    .share_release_tag  (dmatx_cpl_release_tag[TAG_INDEX_W-1:0]),
    .move_tag           (move_tag),
    .move_ctx           (move_ctx),
    .move_port          (move_port),
    .move_span_line     (move_span_line),
    .move_lines         (move_lines),
    .xlate_req_valid    (dmatx_xlate_req_valid),
    .xlate_req          (dmatx_xlate_req),
    .xlate_req_ready    (xlate_dmatx_req_ready),
    .xlate_rsp_in_valid (xlate_rsp_in_valid),
    .xlate_rsp_in_ctx   (xlate_rsp.ctx),
    .xlate_rsp_in_ok    (xlate_rsp.status == XL_OK),
    .xlate_release_valid(dmatx_xlate_release_valid),
    .xlate_release      (dmatx_xlate_release),
    .cpl_alloc_valid    (dmatx_cpl_alloc_valid),
    .cpl_alloc          (dmatx_cpl_alloc),
    .cpl_alloc_ready    (cpl_dmatx_alloc_ready),
    .cpl_alloc_tag      (cpl_dmatx_alloc_tag),
    .cpl_done_valid     (done_in_valid),
    .cpl_done_tag       (done_in_tag),
    .cpl_done_status    (done_in_status),
    .tlptx_req_valid    (dmatx_tlptx_req_valid),
    .tlptx_req          (dmatx_tlptx_req),
    .tlptx_req_ready    (tlptx_dmatx_req_ready),
    .issue_push_ready   (issue_push_ready)
  );

  // ===========================================================================
  // Moves into the frame buffers
  // ===========================================================================

  logic      [        TX_PORTS-1:0] fbuf_write_valid;
  logic      [     FBUF_LINE_W-1:0] fbuf_write_line;
  logic      [          DATA_W-1:0] fbuf_write_data;
  logic      [           CTX_W-1:0] fbuf_write_ctx;
  logic                             fbuf_write_last;
  logic      [                 2:0] fbuf_write_count  [TX_PORTS];

  // Chunk map writes are registered on their way to the map's macros. A read
  // of the map comes at the earliest after the frame's first read completes.
  logic                             map_write_valid_q;
  logic      [CTX_W+MAP_WORD_W-1:0] map_write_addr_q;
  map_word_t                        map_write_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_write_valid_q <= 1'b0;
    end else begin
      map_write_valid_q <= map_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (map_write_valid) begin
      map_write_addr_q <= map_write_addr;
      map_write_word_q <= map_write_word;
    end
  end

  hep_dma_tx_move #(
    .CONTEXTS(CONTEXTS)
  ) u_move (
    .clk              (clk),
    .rst_n            (rst_n),
    .done_valid       (done_in_valid),
    .done_tag         (done_in_tag),
    .done_ok          (done_in_status == RD_OK),
    .move_tag         (move_tag),
    .move_ctx         (move_ctx),
    .move_port        (move_port),
    .move_span_line   (move_span_line),
    .move_lines       (move_lines),
    .map_write_valid  (map_write_valid_q),
    .map_write_addr   (map_write_addr_q),
    .map_write_word   (map_write_word_q),
    .cpl_rd_valid     (dmatx_cpl_rd_valid),
    .cpl_rd           (dmatx_cpl_rd),
    .cpl_rd_data_valid(cpl_dmatx_rd_data_valid),
    .cpl_rd_data      (cpl_dmatx_rd_data),
    .cpl_release_valid(dmatx_cpl_release_valid),
    .cpl_release_tag  (dmatx_cpl_release_tag),
    .fbuf_write_valid (fbuf_write_valid),
    .fbuf_write_line  (fbuf_write_line),
    .fbuf_write_data  (fbuf_write_data),
    .fbuf_write_ctx   (fbuf_write_ctx),
    .fbuf_write_last  (fbuf_write_last),
    .fbuf_write_count (fbuf_write_count)
  );

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic        [TX_PORTS-1:0] finish_valid;
  finish_rec_t                finish_rec   [TX_PORTS];
  logic        [TX_PORTS-1:0] finish_grant;
  logic                       port_valid   [TX_PORTS];
  axis_beat_t                 port_beat    [TX_PORTS];
  logic                       port_ready   [TX_PORTS];

  assign port_ready[0]     = port0_dmatx_ready;
  assign port_ready[1]     = port1_dmatx_ready;
  assign dmatx_port0_valid = port_valid[0];
  assign dmatx_port0_beat  = port_beat[0];
  assign dmatx_port1_valid = port_valid[1];
  assign dmatx_port1_beat  = port_beat[1];

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_port
    logic       [CONTEXTS-1:0] request;
    logic                      grant_valid;
    frame_rec_t                admit_rec;

    // Contexts whose reads have all moved hand their frame to the port
    assign request = ctx_ready & ((q == 0) ? ~ctx_port : ctx_port);

    hep_dma_tx_arbiter #(
      .COUNT(CONTEXTS)
    ) u_handover_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request),
      .advance     (1'b1),
      .grant_valid (grant_valid),
      .grant_onehot(handover_onehot[q]),
      .grant_index ()
    );

    assign handover_valid[q] = grant_valid;

    // The granted context's record, status and count reach the port's frame
    // records from a register, so the hand-over select does not drive the
    // record flags. The frame stays unsendable until then.
    logic                       ready_valid_q;
    logic         [CHUNK_W-1:0] ready_record_q;
    desc_status_e               ready_status_q;
    logic                       ready_count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_valid_q <= 1'b0;
      end else begin
        ready_valid_q <= grant_valid;
      end
    end

    // Selected by an AND-OR on the one-hot grant
    logic         [CHUNK_W-1:0] grant_record;
    desc_status_e               grant_status;
    logic                       grant_aborting;

    always_comb begin
      grant_record   = '0;
      grant_status   = desc_status_e'(0);
      grant_aborting = 1'b0;
      for (int c = 0; c < CONTEXTS; c++) begin
        grant_record   = grant_record | (handover_onehot[q][c] ? desc_q[c].record : '0);
        grant_status   = desc_status_e'(grant_status | (handover_onehot[q][c] ? progress_q[c].status : '0));
        grant_aborting = grant_aborting | (handover_onehot[q][c] && progress_q[c].aborting);
      end
    end

    always_ff @(posedge clk) begin
      if (grant_valid) begin
        ready_record_q <= grant_record;
        ready_status_q <= grant_status;
        ready_count_q  <= !grant_aborting;
      end
    end

    assign admit_rec = '{
        func: alloc_desc_q.func,
        ring: alloc_desc_q.ring,
        index: alloc_desc_q.index,
        length: FRAME_LEN_W'(alloc_desc_q.length),
        line_offset: alloc_desc_q.buffer[5:0],
        status: DESC_ST_OK,
        count: 1'b1
      };

    hep_dma_tx_port #(
      .CONTEXTS(CONTEXTS),
      .CHUNKS  (CHUNKS),
      .RINGS   (RINGS)
    ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .func_quiesce (func_quiesce),
      .reserve_valid(reserve_valid[q]),
      .reserve_count(reserve_count),
      .free_count   (free_count[q]),
      .take_valid   (take_valid[q]),
      .take_chunk   (take_chunk[q]),
      .admit_valid  (alloc_pending_q && (alloc_port_q == 1'(q))),
      .admit_record (alloc_record_q),
      .admit_rec    (admit_rec),
      .link_valid   (link_valid[q]),
      .link_from    (link_from),
      .link_to      (link_to),
      .query_ring   (query_ring[q]),
      .query_held   (query_held[q]),
      .query_whole  (query_whole[q]),
      .query_few    (query_few[q]),
      .ready_valid  (ready_valid_q),
      .ready_record (ready_record_q),
      .ready_status (ready_status_q),
      .ready_count  (ready_count_q),
      .write_valid  (fbuf_write_valid[q]),
      .write_line   (fbuf_write_line),
      .write_data   (fbuf_write_data),
      .write_ctx    (fbuf_write_ctx),
      .write_last   (fbuf_write_last),
      .write_count  (fbuf_write_count[q]),
      .stored_valid (stored_valid[q]),
      .stored_ctx   (stored_ctx[q]),
      .finish_valid (finish_valid[q]),
      .finish_rec   (finish_rec[q]),
      .finish_ready (finish_grant[q]),
      .port_valid   (port_valid[q]),
      .port_beat    (port_beat[q]),
      .port_ready   (port_ready[q])
    );
  end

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
  logic                                     end_valid;
  logic                                     end_port;
  logic                                     end_prefer_q;

  // Frame ends of the two ports take turns, refused descriptors go when no
  // frame ends
  assign end_port    = finish_valid[end_prefer_q] ? end_prefer_q : !end_prefer_q;
  assign end_valid   = (finish_valid != '0) && finish_push_ready;
  assign reject_take = reject_valid && (finish_valid == '0) && finish_push_ready;
  assign finish_push = end_valid || reject_take;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_end_grant
    assign finish_grant[q] = end_valid && (end_port == 1'(q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_prefer_q <= 1'b0;
    end else if (end_valid) begin
      end_prefer_q <= !end_port;
    end
  end

  always_comb begin
    if (end_valid) begin
      finish_push_rec = finish_rec[end_port];
    end else begin
      finish_push_rec = '{
        func: reject_func,
        count: !func_quiesce[reject_func],
        counter: CNT_TX_ERROR,
        ring: reject_ring,
        index: reject_index,
        length: '0,
        status: reject_bad ? DESC_ST_BAD_LENGTH : DESC_ST_XLATE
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
  // Frames held per function, quiesce and reset
  // ===========================================================================

  // A frame counts for its function from admission until it has been sent or
  // dropped. A function is also busy while a descriptor of it waits at the
  // intake.
  logic [NUM_FUNC-1:0] hold_quiesce_ack;
  logic [NUM_FUNC-1:0] hold_reset_ack;
  logic [NUM_FUNC-1:0] waiting_q;
  logic [NUM_FUNC-1:0] quiesce_kept_q;

  hep_func_hold #(
    .NUM_FUNC(NUM_FUNC),
    .FUNC_W  (FUNC_W),
    .COUNT_W (HELD_W)
  ) u_hold (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (1'b0),
    .in_claim   (admit_alloc),
    .in_func    (alloc_desc.func),
    .out_valid  (end_valid),
    .out_func   (finish_rec[end_port].func),
    .quiesce_req(cfg_func_ctrl.quiesce_req),
    .reset_req  (cfg_func_ctrl.reset_req),
    .held_q     (),
    .quiesce_ack(hold_quiesce_ack),
    .reset_ack  (hold_reset_ack)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q      <= '0;
      quiesce_kept_q <= '0;
    end else begin
      waiting_q      <= func_waiting;
      quiesce_kept_q <= cfg_func_ctrl.quiesce_req & dmatx_cfg_quiesce_ack;
    end
  end

  // The acknowledge stays up under its request. A descriptor that the queue
  // manager handed out before the quiesce can still reach the intake after
  // it, and is refused there with status 2 and not counted. The reset waits
  // until such a descriptor has left the intake.
  assign dmatx_cfg_quiesce_ack = (hold_quiesce_ack & ~waiting_q) | quiesce_kept_q;
  assign dmatx_cfg_reset_ack   = hold_reset_ack & ~waiting_q;

endmodule
