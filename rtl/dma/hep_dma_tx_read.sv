// =============================================================================
// hep_dma_tx_read.sv : TX pins, read scheduling and tag table
// =============================================================================

module hep_dma_tx_read
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CONTEXTS    = DMA_TX_CTX,
  parameter  int unsigned PIN_IDS     = XL_TX_PIN_IDS,
  parameter  int unsigned ISSUE_DEPTH = 8,
  localparam int unsigned CTX_W       = $clog2(CONTEXTS),
  localparam int unsigned PIN_W       = $clog2(PIN_IDS)
) (
  input logic clk,
  input logic rst_n,

  // Contexts
  input ctx_desc_t                           desc_q       [CONTEXTS],
  input ctx_progress_t                       progress_q   [CONTEXTS],
  input logic          [         ADDR_W-1:0] look_iova    [CONTEXTS],
  input logic          [         ADDR_W-1:0] prefetch_iova[CONTEXTS],
  input logic          [       CONTEXTS-1:0] want_prefetch,
  input logic          [ADDR_W-1:PAGE_SHIFT] phys_page_q  [CONTEXTS],
  input logic          [      PIN_SLOTS-1:0] want_release [CONTEXTS],
  input pin_handle_t                         slot_handle_q[CONTEXTS][PIN_SLOTS],
  input logic          [       XL_CTX_W-1:0] slot_pin_q   [CONTEXTS][PIN_SLOTS],

  // Context events
  output logic                    pin_load,
  output logic [       CTX_W-1:0] pin_grant_ctx,
  output logic                    prefetch_load,
  output logic [       CTX_W-1:0] prefetch_grant_ctx,
  output logic                    xlate_rsp_valid,
  output logic [       CTX_W-1:0] xlate_rsp_ctx,
  output logic                    release_valid,
  output logic [       CTX_W-1:0] release_ctx,
  output logic [  PIN_SLOT_W-1:0] release_slot,
  output logic                    sched_pick,
  output logic [       CTX_W-1:0] sched_grant_ctx,
  output logic                    alloc_load,
  output logic                    sched_cancel,
  output logic [       CTX_W-1:0] sched_ctx_s1,
  output logic [             9:0] length_s1,
  output logic [READ_LINES_W-1:0] lines_s1,
  output logic                    alloc_grant,
  output logic                    done_valid,
  output logic [       CTX_W-1:0] done_ctx,
  output logic [  PIN_SLOT_W-1:0] done_slot,
  output logic                    done_error,
  output logic                    done_withdrawn,

  // Tags returned to the tracker
  input logic                   share_release_valid,
  input logic [TAG_INDEX_W-1:0] share_release_tag,

  // Tag table read by the move
  input  logic [ TAG_INDEX_W-1:0] move_tag,
  output logic [       CTX_W-1:0] move_ctx,
  output logic                    move_port,
  output logic [ SPAN_LINE_W-1:0] move_span_line,
  output logic [READ_LINES_W-1:0] move_lines,

  // Translation
  output logic                        xlate_req_valid,
  output xlate_req_t                  xlate_req,
  input  logic                        xlate_req_ready,
  input  logic                        xlate_rsp_in_valid,
  input  logic         [XL_CTX_W-1:0] xlate_rsp_in_ctx,
  input  logic                        xlate_rsp_in_ok,
  output logic                        xlate_release_valid,
  output pin_release_t                xlate_release,

  // Completion tracker and egress
  output logic                             cpl_alloc_valid,
  output tag_alloc_req_t                   cpl_alloc,
  input  logic                             cpl_alloc_ready,
  input  logic           [      TAG_W-1:0] cpl_alloc_tag,
  input  logic                             cpl_done_valid,
  input  logic           [TAG_INDEX_W-1:0] cpl_done_tag,
  input  read_status_e                     cpl_done_status,
  output logic                             tlptx_req_valid,
  output egress_req_t                      tlptx_req,
  input  logic                             tlptx_req_ready,
  output logic                             issue_push_ready
);

  localparam int unsigned ISSUE_W = $clog2(ISSUE_DEPTH + 1);
  localparam int unsigned TX_LINES_USED_W = $clog2(CPL_TX_LINES + 1);
  localparam int unsigned TX_TAGS_USED_W = $clog2(CPL_TX_TAGS + 1);

  // ===========================================================================
  // Requests of the contexts
  // ===========================================================================

  logic [CONTEXTS-1:0] want_pin;
  logic [CONTEXTS-1:0] want_sched;
  logic [CONTEXTS-1:0] want_ctx_release;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_want
    logic active;

    assign active = (progress_q[c].state == CTX_ACTIVE) && !progress_q[c].building &&
                    !progress_q[c].aborting && (progress_q[c].status == DESC_ST_OK);
    assign want_pin[c] = active && !progress_q[c].look_busy && (progress_q[c].look_left != '0);
    assign want_sched[c] = active && progress_q[c].armed && !progress_q[c].sched_busy &&
                           (progress_q[c].read_left != '0);
    assign want_ctx_release[c] = (want_release[c] != '0);
  end

  // ===========================================================================
  // Lookups and releases
  // ===========================================================================

  // Pin numbers of the translation unit are lent to contexts one lookup at a
  // time. A number returns when its lookup fails or its pin is released.
  logic [ PIN_IDS-1:0] pin_busy_q;
  logic [   CTX_W-1:0] pin_ctx_q           [PIN_IDS];
  logic [ PIN_IDS-1:0] pin_avail;
  logic [ PIN_IDS-1:0] pin_below;
  logic [ PIN_IDS-1:0] pin_free_onehot;
  logic                pin_free_any;
  logic [   PIN_W-1:0] pin_free_id;
  logic                pin_grant_valid;
  logic                release_grant_valid;
  logic [XL_CTX_W-1:0] release_id;

  // A lent number is marked busy one cycle after its lookup is loaded, so
  // that the arbiter's grant reaches one register rather than every flag.
  // The number taken in the last cycle counts as busy in the meantime. A
  // released number is freed from the registered release, a cycle late.
  logic                pin_take_q;
  logic [ PIN_IDS-1:0] pin_take_onehot_q;
  logic [   CTX_W-1:0] pin_take_ctx_q;

  assign pin_avail    = ~pin_busy_q & ~(pin_take_q ? pin_take_onehot_q : '0);
  assign pin_free_any = (pin_avail != '0);

  // Lowest free number by a prefix OR tree
  always_comb begin
    pin_below = pin_avail << 1;
    for (int span = 1; span < PIN_IDS; span *= 2) begin
      pin_below = pin_below | (pin_below << span);
    end
  end

  assign pin_free_onehot = pin_avail & ~pin_below;

  always_comb begin
    pin_free_id = '0;
    for (int b = 0; b < PIN_W; b++) begin
      for (int i = 0; i < PIN_IDS; i++) begin
        if (((i >> b) & 1) == 1) pin_free_id[b] = pin_free_id[b] | pin_free_onehot[i];
      end
    end
  end

  logic pin_failed;

  assign pin_failed = xlate_rsp_in_valid && !xlate_rsp_in_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_take_q <= 1'b0;
    end else begin
      pin_take_q <= pin_load;
    end
  end

  always_ff @(posedge clk) begin
    pin_take_onehot_q <= pin_free_onehot;
    pin_take_ctx_q    <= pin_grant_ctx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_busy_q <= '0;
    end else begin
      for (int i = 0; i < PIN_IDS; i++) begin
        if (pin_take_q && pin_take_onehot_q[i]) begin
          pin_busy_q[i] <= 1'b1;
        end else if ((pin_failed && xlate_rsp_in_ctx == XL_CTX_W'(i)) ||
                     (xlate_release_valid && xlate_release.ctx == XL_CTX_W'(i))) begin
          pin_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PIN_IDS; i++) begin
      if (pin_take_q && pin_take_onehot_q[i]) pin_ctx_q[i] <= pin_take_ctx_q;
    end
  end

  assign pin_load = pin_grant_valid && pin_free_any && (!xlate_req_valid || xlate_req_ready);

  hep_dma_tx_arbiter #(
    .COUNT(CONTEXTS)
  ) u_pin_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (want_pin),
    .advance     (pin_load),
    .grant_valid (pin_grant_valid),
    .grant_onehot(),
    .grant_index (pin_grant_ctx)
  );

  // Warming lookups take the request register when no pin is asked for
  logic prefetch_grant_valid;

  assign prefetch_load = prefetch_grant_valid && !(pin_grant_valid && pin_free_any) &&
                         (!xlate_req_valid || xlate_req_ready);

  hep_dma_tx_arbiter #(
    .COUNT(CONTEXTS)
  ) u_prefetch_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (want_prefetch),
    .advance     (prefetch_load),
    .grant_valid (prefetch_grant_valid),
    .grant_onehot(),
    .grant_index (prefetch_grant_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlate_req_valid <= 1'b0;
      xlate_req       <= '0;
    end else if (pin_load) begin
      xlate_req_valid <= 1'b1;
      xlate_req <= '{
        ctx: XL_CTX_W'(pin_free_id),
        func: desc_q[pin_grant_ctx].func,
        iova: look_iova[pin_grant_ctx],
        access : ACCESS_READ,
        pin: 1'b1
      };
    end else if (prefetch_load) begin
      xlate_req_valid <= 1'b1;
      xlate_req <= '{
        ctx: '0,
        func: desc_q[prefetch_grant_ctx].func,
        iova: prefetch_iova[prefetch_grant_ctx],
        access : ACCESS_READ,
        pin: 1'b0
      };
    end else if (xlate_req_ready) begin
      xlate_req_valid <= 1'b0;
    end
  end

  assign xlate_rsp_ctx = pin_ctx_q[xlate_rsp_in_ctx[PIN_W-1:0]];
  assign xlate_rsp_valid = xlate_rsp_in_valid &&
                           progress_q[xlate_rsp_ctx].look_busy &&
                           (progress_q[xlate_rsp_ctx].state == CTX_ACTIVE);

  // Contexts take turns, and a context's lowest slot goes first. The grant
  // and its slot are registered before they reach the contexts, and the
  // context stays out of the turn until its slot has cleared.
  logic [  CONTEXTS-1:0] release_request;
  logic [  CONTEXTS-1:0] release_onehot;
  logic [  CONTEXTS-1:0] release_onehot_q;
  logic [ PIN_SLOTS-1:0] release_wanted;
  logic [PIN_SLOT_W-1:0] release_pick_slot;
  logic [     CTX_W-1:0] release_pick_ctx;

  assign release_request = want_ctx_release & ~release_onehot_q;

  hep_dma_tx_arbiter #(
    .COUNT(CONTEXTS)
  ) u_release_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (release_request),
    .advance     (1'b1),
    .grant_valid (release_grant_valid),
    .grant_onehot(release_onehot),
    .grant_index (release_pick_ctx)
  );

  // Slots wanted by the granted context, by an AND-OR select
  always_comb begin
    release_wanted = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      release_wanted = release_wanted | (release_onehot[c] ? want_release[c] : '0);
    end
  end

  always_comb begin
    release_pick_slot = '0;
    for (int k = PIN_SLOTS - 1; k >= 0; k--) begin
      if (release_wanted[k]) release_pick_slot = PIN_SLOT_W'(k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid    <= 1'b0;
      release_onehot_q <= '0;
    end else begin
      release_valid    <= release_grant_valid;
      release_onehot_q <= release_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (release_grant_valid) begin
      release_ctx  <= release_pick_ctx;
      release_slot <= release_pick_slot;
    end
  end

  assign release_id = slot_pin_q[release_ctx][release_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlate_release_valid <= 1'b0;
      xlate_release       <= '0;
    end else begin
      xlate_release_valid <= release_valid;
      if (release_valid) begin
        xlate_release <= '{ctx: release_id, handle: slot_handle_q[release_ctx][release_slot]};
      end
    end
  end

  // ===========================================================================
  // Read scheduling
  // ===========================================================================

  // S0 picks a context, S1 sizes its next read, then the read waits in the
  // tag request register until the tracker grants a tag.
  logic                       sched_grant_valid;
  logic                       sched_valid_s1;
  logic [                9:0] mrrs_s1;
  logic [                9:0] chunk_s1;
  logic [         ADDR_W-1:0] alloc_addr_q;
  logic [                9:0] alloc_length_q;
  logic [   READ_LINES_W-1:0] alloc_lines_q;
  logic [    SPAN_LINE_W-1:0] alloc_span_q;
  logic [          CTX_W-1:0] alloc_ctx_q;
  logic [     PIN_SLOT_W-1:0] alloc_slot_q;
  logic [        ISSUE_W-1:0] issue_count;
  logic [     PAGE_SHIFT-1:0] offset_s1;
  logic [TX_LINES_USED_W-1:0] lines_used_q;
  logic [ TX_TAGS_USED_W-1:0] tags_used_q;
  logic                       share_room;
  logic [    FRAME_LEN_W-1:0] read_left_s1;

  assign alloc_grant = cpl_alloc_valid && cpl_alloc_ready;
  // The read in the tag register and the one loaded both need a queue slot
  assign alloc_load  = sched_valid_s1 && !sched_cancel &&
                       (!cpl_alloc_valid || alloc_grant) &&
                       (32'(issue_count) + 32'(cpl_alloc_valid) < ISSUE_DEPTH) && share_room;
  assign sched_pick = sched_grant_valid && (!sched_valid_s1 || alloc_load || sched_cancel);

  // A read still waiting here when its frame stops is dropped, so that nothing
  // of a quiescing function asks for a tag later
  assign sched_cancel = sched_valid_s1 && (progress_q[sched_ctx_s1].aborting ||
                                           progress_q[sched_ctx_s1].status != DESC_ST_OK);

  hep_dma_tx_arbiter #(
    .COUNT(CONTEXTS)
  ) u_sched_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (want_sched),
    .advance     (sched_pick),
    .grant_valid (sched_grant_valid),
    .grant_onehot(),
    .grant_index (sched_grant_ctx)
  );

  // Reads end at the next naturally aligned MRRS boundary, and so inside 4 KB.
  // The picked context's offset and bytes left are taken at the pick, since
  // they only change when its read is loaded.
  assign chunk_s1  = mrrs_s1 - (10'(offset_s1) & (mrrs_s1 - 10'd1));
  assign length_s1 = (FRAME_LEN_W'(chunk_s1) < read_left_s1) ? chunk_s1 : 10'(read_left_s1);
  assign lines_s1  = READ_LINES_W'((10'(offset_s1[5:0]) + length_s1 + 10'd63) >> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_s1  <= 1'b0;
      cpl_alloc_valid <= 1'b0;
    end else begin
      if (sched_pick) begin
        sched_valid_s1 <= 1'b1;
      end else if (alloc_load || sched_cancel) begin
        sched_valid_s1 <= 1'b0;
      end
      if (alloc_load) begin
        cpl_alloc_valid <= 1'b1;
      end else if (alloc_grant) begin
        cpl_alloc_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_pick) begin
      sched_ctx_s1 <= sched_grant_ctx;
      offset_s1    <= progress_q[sched_grant_ctx].offset;
      read_left_s1 <= progress_q[sched_grant_ctx].read_left;
      mrrs_s1      <= desc_q[sched_grant_ctx].mrrs;
    end
    if (alloc_load) begin
      alloc_ctx_q    <= sched_ctx_s1;
      alloc_addr_q   <= {phys_page_q[sched_ctx_s1], offset_s1};
      alloc_length_q <= length_s1;
      alloc_lines_q  <= lines_s1;
      alloc_span_q   <= progress_q[sched_ctx_s1].span_line;
      alloc_slot_q   <= progress_q[sched_ctx_s1].read_slot[PIN_SLOT_W-1:0];
      cpl_alloc      <= '{func: desc_q[sched_ctx_s1].func, lines: lines_s1, reserved: 1'b0};
    end
  end

  // Read requests to egress after the tag grant
  egress_req_t issue_push_req;

  assign issue_push_req = '{
      kind: EG_MEM_RD,
      func: desc_q[alloc_ctx_q].func,
      tag: cpl_alloc_tag,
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
    .WIDTH($bits(egress_req_t)),
    .DEPTH(ISSUE_DEPTH)
  ) u_issue_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(alloc_grant),
    .push_ready_o(issue_push_ready),
    .push_data_i (issue_push_req),
    .pop_valid_o (tlptx_req_valid),
    .pop_ready_i (tlptx_req_ready),
    .pop_data_o  (tlptx_req),
    .count_o     (issue_count)
  );

  // ===========================================================================
  // Tags
  // ===========================================================================

  logic [       CTX_W-1:0] tag_ctx_q  [NUM_TAGS];
  logic [  PIN_SLOT_W-1:0] tag_slot_q [NUM_TAGS];
  logic                    tag_port_q [NUM_TAGS];
  logic [ SPAN_LINE_W-1:0] tag_span_q [NUM_TAGS];
  logic [READ_LINES_W-1:0] tag_lines_q[NUM_TAGS];
  logic [ TAG_INDEX_W-1:0] grant_tag;
  logic [ TAG_INDEX_W-1:0] done_tag;

  assign grant_tag      = cpl_alloc_tag[TAG_INDEX_W-1:0];
  assign done_tag       = cpl_done_tag;
  assign done_valid     = cpl_done_valid;
  assign done_ctx       = tag_ctx_q[done_tag];
  assign done_slot      = tag_slot_q[done_tag];
  assign done_error     = (cpl_done_status != RD_OK);
  assign done_withdrawn = (cpl_done_status == RD_WITHDRAWN);

  always_ff @(posedge clk) begin
    if (alloc_grant) begin
      tag_ctx_q[grant_tag]   <= alloc_ctx_q;
      tag_slot_q[grant_tag]  <= alloc_slot_q;
      tag_port_q[grant_tag]  <= desc_q[alloc_ctx_q].port;
      tag_span_q[grant_tag]  <= alloc_span_q;
      tag_lines_q[grant_tag] <= alloc_lines_q;
    end
  end

  assign move_ctx = tag_ctx_q[move_tag];
  assign move_port = tag_port_q[move_tag];
  assign move_span_line = tag_span_q[move_tag];
  assign move_lines = tag_lines_q[move_tag];

  // ===========================================================================
  // TX share
  // ===========================================================================

  // A read asks for its tag only when the TX share has a tag and the lines of
  // the largest read free, counting the reads still to be granted. It is then
  // granted within a few cycles, so a read of a function that starts to
  // quiesce never waits for its tag past the quiesce bound.
  assign share_room = (32'(lines_used_q) + READ_LINES_MAX <= CPL_TX_LINES) &&
                      (32'(tags_used_q) < CPL_TX_TAGS);

  // Both sums are formed from registers, and the load only picks one, because
  // the load follows the tracker's tag ready, which arrives late after hold
  // repair has padded it
  logic [TX_LINES_USED_W-1:0] lines_kept;
  logic [TX_LINES_USED_W-1:0] lines_loaded;
  logic [ TX_TAGS_USED_W-1:0] tags_kept;
  logic [ TX_TAGS_USED_W-1:0] tags_loaded;

  assign lines_kept   = lines_used_q -
                        (share_release_valid ? TX_LINES_USED_W'(tag_lines_q[share_release_tag]) : '0);
  assign lines_loaded = lines_kept + TX_LINES_USED_W'(lines_s1);
  assign tags_kept    = tags_used_q - TX_TAGS_USED_W'(share_release_valid);
  assign tags_loaded  = tags_kept + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_used_q <= '0;
      tags_used_q  <= '0;
    end else begin
      lines_used_q <= alloc_load ? lines_loaded : lines_kept;
      tags_used_q  <= alloc_load ? tags_loaded : tags_kept;
    end
  end

endmodule
