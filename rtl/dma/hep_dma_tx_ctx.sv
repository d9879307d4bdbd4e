// =============================================================================
// hep_dma_tx_ctx.sv : state machine of one TX frame context
// =============================================================================

module hep_dma_tx_ctx
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                quiesce,
  input  logic                                alloc_here,
  input  logic          [         FUNC_W-1:0] admit_func,
  input  logic          [         ADDR_W-1:0] admit_buffer,
  input  logic          [    FRAME_LEN_W-1:0] admit_length,
  input  logic          [       CPL_LINE_W:0] admit_lines,
  input  logic                                pin_grant_here,
  input  logic                                xlate_rsp_here,
  input  xlate_status_e                       xlate_status,
  input  logic          [ADDR_W-1:PAGE_SHIFT] xlate_phys_page,
  input  logic          [               30:0] xlate_bytes_to_end,
  input  pin_handle_t                         xlate_handle,
  input  logic                                release_here,
  input  logic                                sched_pick_here,
  input  logic                                load_here,
  input  logic          [                9:0] read_length,
  input  logic          [   READ_LINES_W-1:0] read_lines,
  input  logic                                grant_here,
  input  logic          [    TAG_INDEX_W-1:0] grant_tag,
  input  logic                                accept_here,
  input  logic                                done_here,
  input  logic                                done_error,
  input  logic                                stream_here,
  input  logic                                end_here,
  output ctx_progress_t                       progress_q,
  output logic          [ADDR_W-1:PAGE_SHIFT] iova_page_q,
  output logic          [ADDR_W-1:PAGE_SHIFT] phys_page_q
);

  logic          [PAGE_SHIFT:0] offset_next;
  ctx_progress_t                p;
  ctx_progress_t                p_next;

  assign p           = progress_q;
  assign offset_next = {1'b0, p.offset} + (PAGE_SHIFT + 1)'(read_length);

  always_comb begin
    p_next             = p;

    // Reads waiting for their done event, and for egress
    p_next.outstanding = p.outstanding + 7'(load_here) - 7'(done_here);
    p_next.unaccepted  = p.unaccepted + 4'(load_here) - 4'(accept_here);

    if (p.state != CTX_FREE && quiesce) begin
      p_next.aborting = 1'b1;
    end
    if (done_here && done_error) begin
      p_next.status = DESC_ST_READ_ERROR;
    end

    if (sched_pick_here) begin
      p_next.sched_busy = 1'b1;
    end
    if (load_here) begin
      p_next.sched_busy = 1'b0;
      p_next.offset     = offset_next[PAGE_SHIFT-1:0];
      p_next.remaining  = p.remaining - FRAME_LEN_W'(read_length);
      p_next.page_left  = p.page_left - FRAME_LEN_W'(read_length);
      p_next.lines_left = p.lines_left - (CPL_LINE_W + 1)'(read_lines);
    end
    if (grant_here) begin
      p_next.tags     = p.tags + 7'd1;
      p_next.last_tag = grant_tag;
      if (p.tags == '0) p_next.first_tag = grant_tag;
    end

    case (p.state)
      CTX_FREE: begin
        if (alloc_here) begin
          p_next            = '0;
          p_next.status     = DESC_ST_OK;
          p_next.offset     = admit_buffer[PAGE_SHIFT-1:0];
          p_next.remaining  = admit_length;
          p_next.lines_left = admit_lines;
          if (admit_func == FUNC_W'(PF_FUNC)) begin
            p_next.state     = CTX_READ;
            p_next.page_left = admit_length;
          end else begin
            p_next.state = CTX_PIN_REQ;
          end
        end
      end

      CTX_PIN_REQ: begin
        if (p.aborting) begin
          p_next.state  = CTX_READY;
          p_next.status = DESC_ST_XLATE;
        end else if (pin_grant_here) begin
          p_next.state = CTX_PIN_WAIT;
        end
      end

      CTX_PIN_WAIT: begin
        if (xlate_rsp_here) begin
          if (xlate_status == XL_OK) begin
            p_next.pinned = 1'b1;
            p_next.handle = xlate_handle;
            if (p_next.aborting) begin
              p_next.state  = CTX_RELEASE;
              p_next.status = DESC_ST_XLATE;
            end else begin
              p_next.state = CTX_READ;
              p_next.page_left = (xlate_bytes_to_end < 31'(p.remaining)) ?
                                 FRAME_LEN_W'(xlate_bytes_to_end) : p.remaining;
            end
          end else begin
            p_next.state  = CTX_READY;
            p_next.status = DESC_ST_XLATE;
          end
        end
      end

      CTX_READ: begin
        // A page is done when every read under it has its done event
        if ((p.page_left == '0 || p.aborting || p.status != DESC_ST_OK) &&
            !p.sched_busy && !sched_pick_here && p_next.outstanding == '0 &&
            p_next.unaccepted == '0) begin
          if (p.aborting && p_next.status == DESC_ST_OK) p_next.status = DESC_ST_XLATE;
          if (p.pinned) begin
            p_next.state = CTX_RELEASE;
          end else begin
            p_next.state = CTX_READY;
          end
        end
      end

      CTX_RELEASE: begin
        if (release_here) begin
          p_next.pinned = 1'b0;
          if (p.aborting && p.status == DESC_ST_OK) p_next.status = DESC_ST_XLATE;
          if (p.remaining == '0 || p.aborting || p.status != DESC_ST_OK) begin
            p_next.state = CTX_READY;
          end else begin
            p_next.state = CTX_PIN_REQ;
          end
        end
      end

      CTX_READY: begin
        if (stream_here) begin
          p_next.state = CTX_STREAM;
        end
      end

      CTX_STREAM: begin
        if (end_here) begin
          p_next.state = CTX_FREE;
        end
      end

      default: p_next.state = CTX_FREE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q <= '0;
    end else begin
      progress_q <= p_next;
    end
  end

  // Page numbers move on when a read ends on a 4 KB boundary
  always_ff @(posedge clk) begin
    if (alloc_here) begin
      iova_page_q <= admit_buffer[ADDR_W-1:PAGE_SHIFT];
      phys_page_q <= admit_buffer[ADDR_W-1:PAGE_SHIFT];
    end else begin
      if (xlate_rsp_here) begin
        phys_page_q <= xlate_phys_page;
      end else if (load_here && offset_next[PAGE_SHIFT]) begin
        phys_page_q <= phys_page_q + 1'b1;
      end
      if (load_here && offset_next[PAGE_SHIFT]) begin
        iova_page_q <= iova_page_q + 1'b1;
      end
    end
  end

endmodule
