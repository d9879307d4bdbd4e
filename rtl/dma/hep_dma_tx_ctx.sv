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
  input  logic                                halt,
  input  logic                                alloc_here,
  input  logic                                admit_pf,
  input  logic          [         ADDR_W-1:0] admit_buffer,
  input  logic          [    FRAME_LEN_W-1:0] admit_length,
  input  logic                                build_done_here,
  input  logic                                pin_grant_here,
  input  logic                                prefetch_here,
  input  logic                                xlate_rsp_here,
  input  xlate_status_e                       xlate_status,
  input  logic          [ADDR_W-1:PAGE_SHIFT] xlate_phys_page,
  input  logic          [               30:0] xlate_bytes_to_end,
  input  pin_handle_t                         xlate_handle,
  input  logic          [       XL_CTX_W-1:0] xlate_pin,
  input  logic                                release_here,
  input  logic          [     PIN_SLOT_W-1:0] release_slot,
  input  logic                                sched_pick_here,
  input  logic                                load_here,
  input  logic                                cancel_here,
  input  logic          [                9:0] read_length,
  input  logic          [   READ_LINES_W-1:0] read_lines,
  input  logic                                done_here,
  input  logic          [     PIN_SLOT_W-1:0] done_slot,
  input  logic                                done_error,
  input  logic                                done_withdrawn,
  input  logic                                stored_here,
  input  logic                                handover_here,
  output ctx_progress_t                       progress_q,
  output logic          [         ADDR_W-1:0] look_iova,
  output logic                                want_prefetch,
  output logic          [         ADDR_W-1:0] prefetch_iova,
  output logic          [ADDR_W-1:PAGE_SHIFT] phys_page_q,
  output logic          [      PIN_SLOTS-1:0] want_release,
  output pin_handle_t                         slot_handle_q     [PIN_SLOTS],
  output logic          [       XL_CTX_W-1:0] slot_pin_q        [PIN_SLOTS]
);

  localparam int unsigned PAGE_HI_W = ADDR_W - PAGE_SHIFT;

  ctx_progress_t                   p;
  ctx_progress_t                   p_next;
  logic          [   PAGE_SHIFT:0] offset_next;
  logic          [  PIN_SLOTS-1:0] pinned_q;
  logic          [  PIN_SLOTS-1:0] pinned_next;
  logic          [     OPEN_W-1:0] open_q       [PIN_SLOTS];
  logic          [  PAGE_HI_W-1:0] slot_phys_q  [PIN_SLOTS];
  logic          [FRAME_LEN_W-1:0] slot_length_q[PIN_SLOTS];
  logic          [  PAGE_HI_W-1:0] look_page_q;
  logic          [ PIN_SLOT_W-1:0] look_index;
  logic          [ PIN_SLOT_W-1:0] read_index;
  logic          [FRAME_LEN_W-1:0] covered;
  logic          [            2:0] look_pages;
  logic                            stop;
  logic                            arm;
  logic                            opens_clear;

  assign p = progress_q;

  // Page plus a step of up to 7. The upper bits take their increment, built
  // from flops alone, when the low bits carry, so a late step or enable does
  // not meet the whole carry chain.
  localparam int unsigned PAGE_LOW_W = 16;

  function automatic logic [PAGE_HI_W-1:0] page_plus(logic [PAGE_HI_W-1:0] page, logic [2:0] step);
    logic [PAGE_LOW_W:0] low;
    low = {1'b0, page[PAGE_LOW_W-1:0]} + (PAGE_LOW_W + 1)'(step);
    return {low[PAGE_LOW_W] ? page[PAGE_HI_W-1:PAGE_LOW_W] + 1'b1 : page[PAGE_HI_W-1:PAGE_LOW_W],
            low[PAGE_LOW_W-1:0]};
  endfunction

  assign offset_next = {1'b0, p.offset} + (PAGE_SHIFT + 1)'(read_length);
  assign look_index = p.look_slot[PIN_SLOT_W-1:0];
  assign read_index = p.read_slot[PIN_SLOT_W-1:0];
  assign stop = p.aborting || (p.status != DESC_ST_OK);

  // The first lookup is made before any read, while the offset is the buffer's
  assign look_iova = {look_page_q, (p.look_slot == '0) ? p.offset : {PAGE_SHIFT{1'b0}}};

  // Bytes of the frame under the pin being taken
  assign covered  = (xlate_bytes_to_end < 31'(p.look_left)) ? FRAME_LEN_W'(xlate_bytes_to_end) :
                                                              p.look_left;

  // Pages that the lookup moves on by. The offset plus the smaller of two
  // counts, shifted down, is the smaller of the two sums shifted down, so the
  // sum for the frame's bytes left is formed from flops and the answer's sum
  // meets it only in a 3-bit compare.
  logic [            2:0] pages_left;
  logic [31-PAGE_SHIFT:0] rsp_pages;
  logic [            2:0] pages_rsp;

  assign pages_left = 3'(((PAGE_SHIFT + 3)'(look_iova[PAGE_SHIFT-1:0]) +
                          (PAGE_SHIFT + 3)'(p.look_left)) >> PAGE_SHIFT);
  assign rsp_pages  = (32 - PAGE_SHIFT)'((32'(look_iova[PAGE_SHIFT-1:0]) +
                                          32'(xlate_bytes_to_end)) >> PAGE_SHIFT);
  assign pages_rsp  = (rsp_pages[31-PAGE_SHIFT:3] != '0) ? 3'd7 : rsp_pages[2:0];
  assign look_pages = (pages_rsp < pages_left) ? pages_rsp : pages_left;

  assign arm = (p.state == CTX_ACTIVE) && !p.building && !p.armed && !stop && (p.remaining != '0) &&
               (p.read_slot < SLOT_COUNT_W'(PIN_SLOTS)) && pinned_q[read_index];

  always_comb begin
    opens_clear = 1'b1;
    for (int k = 0; k < PIN_SLOTS; k++) begin
      if (open_q[k] != '0) opens_clear = 1'b0;
    end
  end

  // ===========================================================================
  // Warming lookups
  // ===========================================================================

  // The later pages of a VF frame are looked up without a pin at admission,
  // so that their pinning lookups, made one at a time, find them in the IOTLB.
  logic [PAGE_HI_W-1:0] prefetch_page_q;
  logic [          1:0] prefetch_count_q;
  assign want_prefetch = (p.state == CTX_ACTIVE) && !stop && (prefetch_count_q != '0);
  assign prefetch_iova = {prefetch_page_q, {PAGE_SHIFT{1'b0}}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count_q <= '0;
    end else if (alloc_here) begin
      prefetch_count_q <= admit_pf ? 2'd0 :
                          2'(({1'b0, admit_buffer[PAGE_SHIFT-1:0]} + 14'(admit_length) - 14'd1) >>
                             PAGE_SHIFT);
    end else if (prefetch_here) begin
      prefetch_count_q <= prefetch_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_here) begin
      prefetch_page_q <= admit_buffer[ADDR_W-1:PAGE_SHIFT] + 1'b1;
    end else if (prefetch_here) begin
      prefetch_page_q <= page_plus(prefetch_page_q, 3'd1);
    end
  end

  // ===========================================================================
  // Releases
  // ===========================================================================

  // A slot is released once every read under it has its done event and no
  // further read can be loaded under it.
  for (genvar k = 0; k < PIN_SLOTS; k++) begin : g_release
    logic loads_over;

    assign loads_over = (p.read_slot > SLOT_COUNT_W'(k)) ||
                        (stop && !(p.sched_busy && read_index == PIN_SLOT_W'(k)));
    assign want_release[k] = (p.state == CTX_ACTIVE) && pinned_q[k] && (open_q[k] == '0) &&
                             loads_over;
  end

  // ===========================================================================
  // Progress
  // ===========================================================================

  always_comb begin
    p_next      = p;
    pinned_next = pinned_q;

    if (p.state != CTX_FREE && quiesce) begin
      p_next.aborting = 1'b1;
    end

    // Without Bus Master Enable the frame ends as refused at admission
    if (p.state == CTX_ACTIVE && halt && p.status == DESC_ST_OK) begin
      p_next.status = DESC_ST_XLATE;
    end

    // The first failure gives the status. A read that egress withdrew, from a
    // function in reset or without Bus Master Enable, ends as refused (2)
    // rather than as a read error (3).
    if (done_here && done_error && p_next.status == DESC_ST_OK) begin
      p_next.status = done_withdrawn ? DESC_ST_XLATE : DESC_ST_READ_ERROR;
    end
    if (build_done_here) begin
      p_next.building = 1'b0;
    end

    // Reads done but not yet stored in the frame buffer
    if ((done_here && !done_error) != stored_here) begin
      p_next.moving = stored_here ? p.moving - 1'b1 : p.moving + 1'b1;
    end

    // Lookups, one at a time and in page order
    if (pin_grant_here) begin
      p_next.look_busy = 1'b1;
    end
    if (xlate_rsp_here) begin
      p_next.look_busy = 1'b0;
      if (xlate_status == XL_OK) begin
        pinned_next[look_index] = 1'b1;
        p_next.look_left        = p.look_left - covered;
        p_next.look_slot        = p.look_slot + 1'b1;
      end else if (p_next.status == DESC_ST_OK) begin
        p_next.status = DESC_ST_XLATE;
      end
    end
    if (release_here) begin
      pinned_next[release_slot] = 1'b0;
    end

    // Reads under the armed slot
    if (arm) begin
      p_next.armed     = 1'b1;
      p_next.read_left = slot_length_q[read_index];
    end
    if (sched_pick_here) begin
      p_next.sched_busy = 1'b1;
    end
    if (cancel_here) begin
      p_next.sched_busy = 1'b0;
    end
    if (load_here) begin
      p_next.sched_busy = 1'b0;
      p_next.offset     = offset_next[PAGE_SHIFT-1:0];
      p_next.remaining  = p.remaining - FRAME_LEN_W'(read_length);
      p_next.read_left  = p.read_left - FRAME_LEN_W'(read_length);
      p_next.span_line  = p.span_line + SPAN_LINE_W'(read_lines);
      if (p.read_left == FRAME_LEN_W'(read_length)) begin
        p_next.armed     = 1'b0;
        p_next.read_slot = p.read_slot + 1'b1;
      end
    end
    case (p.state)
      CTX_FREE: begin
        if (alloc_here) begin
          p_next           = '0;
          pinned_next      = '0;
          p_next.state     = CTX_ACTIVE;
          p_next.status    = DESC_ST_OK;
          p_next.offset    = admit_buffer[PAGE_SHIFT-1:0];
          p_next.remaining = admit_length;
          p_next.building  = !build_done_here;
          // PF reads are not translated and run under no pin
          if (admit_pf) begin
            p_next.armed     = 1'b1;
            p_next.read_left = admit_length;
          end else begin
            p_next.look_left = admit_length;
          end
        end
      end

      CTX_ACTIVE: begin
        // Ends when nothing is left to read or read is stopped, and no lookup,
        // read, move or pin is outstanding
        if ((p.remaining == '0 || stop) && !p.building && !p.look_busy && !p.sched_busy &&
            !sched_pick_here && !load_here && opens_clear && !done_here && p.moving == '0 &&
            pinned_next == '0 && pinned_q == '0) begin
          p_next.state = CTX_READY;
          if (p.aborting && p_next.status == DESC_ST_OK) p_next.status = DESC_ST_XLATE;
        end
      end

      CTX_READY: begin
        if (handover_here) begin
          p_next.state = CTX_FREE;
        end
      end

      default: p_next.state = CTX_FREE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q <= '0;
      pinned_q   <= '0;
    end else begin
      progress_q <= p_next;
      pinned_q   <= pinned_next;
    end
  end

  // ===========================================================================
  // Reads outstanding per slot
  // ===========================================================================

  for (genvar k = 0; k < PIN_SLOTS; k++) begin : g_open
    logic up;
    logic down;

    assign up   = load_here && (read_index == PIN_SLOT_W'(k));
    assign down = done_here && (done_slot == PIN_SLOT_W'(k));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[k] <= '0;
      end else if (alloc_here) begin
        open_q[k] <= '0;
      end else if (up != down) begin
        open_q[k] <= up ? open_q[k] + 1'b1 : open_q[k] - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Slot translations and page numbers
  // ===========================================================================

  for (genvar k = 0; k < PIN_SLOTS; k++) begin : g_slot
    always_ff @(posedge clk) begin
      if (xlate_rsp_here && xlate_status == XL_OK && look_index == PIN_SLOT_W'(k)) begin
        slot_phys_q[k]   <= xlate_phys_page;
        slot_length_q[k] <= covered;
        slot_handle_q[k] <= xlate_handle;
        slot_pin_q[k]    <= xlate_pin;
      end
    end
  end

  // The next lookup starts where the pin just taken ends, on a page boundary
  always_ff @(posedge clk) begin
    if (alloc_here) begin
      look_page_q <= admit_buffer[ADDR_W-1:PAGE_SHIFT];
    end else if (xlate_rsp_here && xlate_status == XL_OK) begin
      look_page_q <= page_plus(look_page_q, look_pages);
    end
  end

  // Physical page moves on when a read ends on a 4 KB boundary
  always_ff @(posedge clk) begin
    if (alloc_here) begin
      phys_page_q <= admit_buffer[ADDR_W-1:PAGE_SHIFT];
    end else if (arm) begin
      phys_page_q <= slot_phys_q[read_index];
    end else if (load_here && offset_next[PAGE_SHIFT]) begin
      phys_page_q <= page_plus(phys_page_q, 3'd1);
    end
  end

endmodule
