// =============================================================================
// hep_queue_mgr_fetch.sv : descriptor reads from translation to fill
// =============================================================================

module hep_queue_mgr_fetch
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int PAIRS = NUM_QUEUE_PAIRS
) (
  input logic                clk,
  input logic                rst_n,
  input logic                clear_all,
  input logic [NUM_FUNC-1:0] quiesce_req,
  input logic [NUM_FUNC-1:0] bus_master,

  // Slot reservation by the ring stage
  output logic                          slot_avail,
  output logic       [ READ_SLOT_W-1:0] slot_id,
  input  logic                          slot_take,
  input  logic       [      RING_W-1:0] slot_take_ring,
  input  logic       [      FUNC_W-1:0] slot_take_func,
  input  logic                          slot_release,
  input  logic       [ READ_SLOT_W-1:0] slot_release_id,
  output logic       [  READ_SLOTS-1:0] slot_stale,
  input  logic                          slot_park,
  input  logic                          slot_free,
  input  logic       [ READ_SLOT_W-1:0] slot_event_id,
  input  logic                          kill_valid,
  input  logic       [      RING_W-1:0] kill_ring,
  input  logic                          halt_valid,
  input  logic                          fetch_rec_valid,
  input  fetch_rec_t                    fetch_rec,
  input  logic                          wake_valid,
  input  logic       [      RING_W-1:0] wake_ring,
  input  logic       [RING_INDEX_W-1:0] wake_start,
  output logic                          retire_valid,
  output retire_t                       retire,
  input  logic                          retire_take,

  // Translation
  output logic                         xlate_req_valid,
  output xlate_req_t                   xlate_req,
  input  logic                         xlate_req_ready,
  input  logic                         xlate_rsp_valid,
  input  xlate_rsp_t                   xlate_rsp,
  output logic                         unpin_valid,
  output pin_release_t                 unpin,
  input  logic                         unpin_take,
  output logic                         prefetch_valid,
  output xlate_prefetch_t              prefetch,
  input  logic                         prefetch_take,
  input  logic                         tx_prefetch_valid,
  input  logic            [FUNC_W-1:0] tx_prefetch_func,
  input  logic            [IOVA_W-1:0] tx_prefetch_buffer,
  input  logic            [      15:0] tx_prefetch_length,

  // Completion tracker
  output logic                        alloc_valid,
  output tag_alloc_req_t              alloc,
  input  logic                        alloc_ready,
  input  logic           [ TAG_W-1:0] alloc_tag,
  input  logic                        done_valid,
  input  read_done_t                  done,
  output logic                        line_rd_valid,
  output cpl_rd_req_t                 line_rd,
  input  logic                        line_data_valid,
  input  logic           [DATA_W-1:0] line_data,
  output logic                        tag_release_valid,
  output logic           [ TAG_W-1:0] tag_release,

  // Egress
  output logic        mrd_valid,
  output egress_req_t mrd,
  input  logic        mrd_ready,

  // Descriptor store
  output logic                    fill_valid,
  output logic [     CHUNK_W-1:0] fill_chunk[DESC_BATCH],
  output logic [  DESC_BATCH-1:0] fill_lanes,
  output logic [DESC_ENTRY_W-1:0] fill_entry[DESC_BATCH],

  // Read limit of the function of the fetch in the ring read step
  output logic limit_reached,

  output logic [NUM_FUNC-1:0] func_busy
);

  typedef enum logic [3:0] {
    S_FREE     = 4'd0,
    S_RESERVED = 4'd1,
    S_XREQ     = 4'd2,
    S_XWAIT    = 4'd3,
    S_ISSUE    = 4'd4,
    S_ALLOC    = 4'd5,
    S_ISSUED   = 4'd6,
    S_FILL     = 4'd7,
    S_RETIRE   = 4'd8,
    S_PARKED   = 4'd9,
    S_FAULT    = 4'd10
  } slot_state_e;

  // ===========================================================================
  // Slot table
  // ===========================================================================

  slot_state_e                    state_q  [READ_SLOTS];
  logic        [      RING_W-1:0] ring_q   [READ_SLOTS];
  logic        [      FUNC_W-1:0] func_q   [READ_SLOTS];
  logic        [RING_INDEX_W-1:0] start_q  [READ_SLOTS];
  logic        [RING_INDEX_W-1:0] finish_q [READ_SLOTS];
  logic        [             3:0] count_q  [READ_SLOTS];
  logic        [     CHUNK_W-1:0] chunk_q  [READ_SLOTS];
  logic        [      ADDR_W-1:0] addr_q   [READ_SLOTS];
  logic        [       TAG_W-1:0] tag_q    [READ_SLOTS];
  pin_handle_t                    handle_q [READ_SLOTS];
  logic        [  READ_SLOTS-1:0] stale_q;
  logic        [  READ_SLOTS-1:0] pinned_q;
  logic        [  READ_SLOTS-1:0] unpin_q;
  logic        [  READ_SLOTS-1:0] failed_q;
  logic        [  READ_SLOTS-1:0] tagged_q;
  logic        [  READ_SLOTS-1:0] halt_q;

  assign slot_stale = stale_q;

  // Quiesce requests padded to the range of a function index
  logic [2**FUNC_W-1:0] quiesce_padded;

  assign quiesce_padded = (2 ** FUNC_W)'(quiesce_req);

  logic [2**FUNC_W-1:0] bus_master_padded;

  assign bus_master_padded = (2 ** FUNC_W)'(bus_master);

  // Free slot pick
  logic [READ_SLOTS-1:0] slot_free_map;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      slot_free_map[s] = state_q[s] == S_FREE && !unpin_q[s];
    end
  end

  hep_queue_mgr_pick #(
    .WIDTH (READ_SLOTS),
    .GROUP (8),
    .ROTATE(1'b0)
  ) u_slot_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (slot_free_map),
    .take      (slot_take),
    .pick_valid(slot_avail),
    .pick_index(slot_id)
  );

  // A slot is reserved a cycle after its take. The pick holds a taken slot
  // back long enough.
  logic                   take_valid_q;
  logic [READ_SLOT_W-1:0] take_slot_q;
  logic [     RING_W-1:0] take_ring_q;
  logic [     FUNC_W-1:0] take_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
      take_slot_q  <= '0;
      take_ring_q  <= '0;
      take_func_q  <= '0;
    end else begin
      take_valid_q <= slot_take && slot_avail && !clear_all;
      take_slot_q  <= slot_id;
      take_ring_q  <= slot_take_ring;
      take_func_q  <= slot_take_func;
    end
  end

  // ===========================================================================
  // Translation requests
  // ===========================================================================

  logic                   xreq_found;
  logic [READ_SLOT_W-1:0] xreq_pick;
  logic                   xreq_valid_q;
  logic [READ_SLOT_W-1:0] xreq_slot_q;

  always_comb begin
    xreq_found = 1'b0;
    xreq_pick  = '0;
    for (int s = READ_SLOTS - 1; s >= 0; s--) begin
      if (state_q[s] == S_XREQ && !stale_q[s] && !halt_q[s] && !quiesce_padded[func_q[s]]) begin
        xreq_found = 1'b1;
        xreq_pick  = READ_SLOT_W'(s);
      end
    end
  end

  assign xlate_req_valid  = xreq_valid_q;
  assign xlate_req.ctx    = XL_CTX_W'(xreq_slot_q);
  assign xlate_req.func   = func_q[xreq_slot_q];
  assign xlate_req.iova   = addr_q[xreq_slot_q];
  assign xlate_req.access = ACCESS_READ;
  assign xlate_req.pin    = 1'b1;

  logic xreq_load;
  logic xreq_sent;

  assign xreq_sent = xreq_valid_q && xlate_req_ready;
  assign xreq_load = xreq_found && (!xreq_valid_q || xreq_sent) && !clear_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xreq_valid_q <= 1'b0;
      xreq_slot_q  <= '0;
    end else if (clear_all) begin
      xreq_valid_q <= 1'b0;
    end else begin
      if (xreq_sent) xreq_valid_q <= 1'b0;
      if (xreq_load && !(xreq_sent && xreq_pick == xreq_slot_q)) begin
        xreq_valid_q <= 1'b1;
        xreq_slot_q  <= xreq_pick;
      end
    end
  end

  // Responses are registered before they reach the slots
  logic                            xrsp_mine;
  logic          [READ_SLOT_W-1:0] xrsp_slot;
  xlate_status_e                   xrsp_status_q;
  logic          [     ADDR_W-1:0] xrsp_addr_q;
  pin_handle_t                     xrsp_handle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xrsp_mine <= 1'b0;
    end else begin
      xrsp_mine <= xlate_rsp_valid && xlate_rsp.ctx < XL_CTX_W'(READ_SLOTS) && !clear_all;
    end
  end

  // Fields are taken in every cycle and read only under xrsp_mine, so that
  // the port's valid does not become their load enable
  always_ff @(posedge clk) begin
    xrsp_slot     <= READ_SLOT_W'(xlate_rsp.ctx);
    xrsp_status_q <= xlate_rsp.status;
    xrsp_addr_q   <= xlate_rsp.phys_addr;
    xrsp_handle_q <= xlate_rsp.handle;
  end


  // ===========================================================================
  // Tag allocation and read request
  // ===========================================================================

  logic                             issue_found;
  logic           [READ_SLOT_W-1:0] issue_pick;
  logic           [ READ_SLOTS-1:0] slot_allowed;
  logic           [ READ_SLOTS-1:0] issue_allowed_q;
  logic                             alloc_valid_q;
  logic           [READ_SLOT_W-1:0] alloc_slot_q;
  tag_alloc_req_t                   alloc_q;
  logic                             mrd_valid_q;
  logic           [READ_SLOT_W-1:0] mrd_slot_q;
  egress_req_t                      mrd_q;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) slot_allowed[s] = bus_master_padded[func_q[s]];
  end

  always_comb begin
    issue_found = 1'b0;
    issue_pick  = '0;
    for (int s = READ_SLOTS - 1; s >= 0; s--) begin
      if (state_q[s] == S_ISSUE && issue_allowed_q[s] && !stale_q[s] && !halt_q[s]
          && !quiesce_padded[func_q[s]] && slot_allowed[s]) begin
        issue_found = 1'b1;
        issue_pick  = READ_SLOT_W'(s);
      end
    end
  end

  // The tag request and the read request are registered whole, so that the
  // ports to the tracker and to egress come straight from registers.
  //
  // The pick passes over slots whose function lacks Bus Master Enable, and
  // such slots fail in place. A loaded request reads the bit again in every
  // cycle it waits, and is refused without being shown once its function
  // has lost it. A shown request must be granted in the same cycle, so it is
  // shown only on the tracker's offer of the last cycle. The tracker
  // withdraws an offer of this port only after a grant or at a PF reset, and
  // the register keeps alloc_ready off the path to alloc_valid.
  logic                  alloc_load;
  logic                  alloc_allowed_q;
  logic                  alloc_offer_q;
  logic                  alloc_granted;
  logic                  alloc_refused;

  assign alloc_load    = !alloc_valid_q && !mrd_valid_q && issue_found;

  assign alloc_valid   = alloc_valid_q && alloc_allowed_q && alloc_offer_q;
  assign alloc         = alloc_q;
  assign alloc_granted = alloc_valid && alloc_ready;
  assign alloc_refused = alloc_valid_q && !alloc_allowed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q   <= 1'b0;
      alloc_slot_q    <= '0;
      alloc_allowed_q <= 1'b0;
      alloc_offer_q   <= 1'b0;
      mrd_valid_q     <= 1'b0;
      mrd_slot_q      <= '0;
    end else if (clear_all) begin
      alloc_valid_q   <= 1'b0;
      alloc_allowed_q <= 1'b0;
      alloc_offer_q   <= 1'b0;
      mrd_valid_q     <= 1'b0;
    end else begin
      alloc_offer_q <= alloc_ready && !alloc_granted;
      if (alloc_load) alloc_allowed_q <= 1'b1;
      else            alloc_allowed_q <= slot_allowed[alloc_slot_q];
      if (alloc_granted) begin
        alloc_valid_q <= 1'b0;
        mrd_valid_q   <= 1'b1;
        mrd_slot_q    <= alloc_slot_q;
      end else if (alloc_refused) begin
        alloc_valid_q <= 1'b0;
      end else if (alloc_load) begin
        alloc_valid_q <= 1'b1;
        alloc_slot_q  <= issue_pick;
      end
      if (mrd_valid_q && mrd_ready) mrd_valid_q <= 1'b0;
    end
  end

  tag_alloc_req_t alloc_next;
  egress_req_t    mrd_next;

  always_comb begin
    alloc_next          = '0;
    alloc_next.func     = func_q[issue_pick];
    alloc_next.lines    = lines_of(start_q[issue_pick][SLOT_W-1:0], count_q[issue_pick]);
    mrd_next            = '0;
    mrd_next.kind       = EG_MEM_RD;
    mrd_next.func       = func_q[alloc_slot_q];
    mrd_next.tag        = alloc_tag;
    mrd_next.addr       = addr_q[alloc_slot_q];
    mrd_next.byte_count = BYTE_COUNT_W'({count_q[alloc_slot_q], 4'd0});
  end

  // The read request is loaded in every cycle in which no read waits for
  // egress, so that alloc_ready does not become its load enable. The grant
  // cycle is the last such cycle and leaves the granted request.
  always_ff @(posedge clk) begin
    if (alloc_load) alloc_q <= alloc_next;
    if (!mrd_valid_q) mrd_q <= mrd_next;
  end

  assign mrd       = mrd_q;

  assign mrd_valid = mrd_valid_q;

  // Done events are registered, then find their slot by tag
  logic                           done_event_valid_q;
  logic         [      TAG_W-1:0] done_event_tag_q;
  read_status_e                   done_event_status_q;
  logic                           done_hit;
  logic         [READ_SLOT_W-1:0] done_slot;
  logic         [ READ_SLOTS-1:0] done_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_event_valid_q <= 1'b0;
    end else begin
      done_event_valid_q <= done_valid && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    done_event_tag_q    <= done.tag;
    done_event_status_q <= done.status;
  end

  // A tag is held by one slot at most, so the match is one-hot
  always_comb begin
    done_slot = '0;
    for (int s = 0; s < READ_SLOTS; s++) begin
      done_match[s] = (state_q[s] == S_ISSUED || state_q[s] == S_ALLOC)
                   && tag_q[s] == done_event_tag_q;
      done_slot = done_slot | (done_match[s] ? READ_SLOT_W'(s) : '0);
    end
  end

  assign done_hit = done_match != '0;

  // ===========================================================================
  // Fill
  // ===========================================================================

  logic                   fill_push;
  logic [READ_SLOT_W-1:0] fill_slot_q;
  logic                   fill_closing;
  logic                   fill_keep;
  logic                   fill_busy;
  logic                   wake_push;
  logic [READ_SLOT_W-1:0] wake_slot;
  logic                   line_rd_q1;
  logic                   line_rd_q2;
  logic                   line_rd_q3;
  logic                   prefetch_room;

  // A failed translation takes the fill path without line reads, after
  // any done event of the same cycle.
  logic                   fault_found;
  logic [READ_SLOT_W-1:0] fault_pick;
  logic                   fault_push;
  logic                   done_push;

  always_comb begin
    fault_found = 1'b0;
    fault_pick  = '0;
    for (int s = READ_SLOTS - 1; s >= 0; s--) begin
      if (state_q[s] == S_FAULT) begin
        fault_found = 1'b1;
        fault_pick  = READ_SLOT_W'(s);
      end
    end
  end

  // Reads of one ring take their tags and are filled in fetch order
  logic [READ_SLOTS-1:0] before_fill;
  logic [READ_SLOTS-1:0] before_tag;
  logic [READ_SLOTS-1:0] fill_allowed_q;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      before_tag[s]  = (state_q[s] == S_XREQ || state_q[s] == S_XWAIT || state_q[s] == S_ISSUE)
                    && !stale_q[s];
      before_fill[s] = (state_q[s] == S_XREQ || state_q[s] == S_XWAIT || state_q[s] == S_ISSUE
                        || state_q[s] == S_ALLOC || state_q[s] == S_ISSUED
                        || state_q[s] == S_FAULT || state_q[s] == S_FILL)
                    && !stale_q[s];
    end
  end

  hep_queue_mgr_fill_order u_fill_order (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear_all      (clear_all),
    .before_fill    (before_fill),
    .before_tag     (before_tag),
    .ring_q         (ring_q),
    .stale_q        (stale_q),
    .fetch_rec_valid(fetch_rec_valid),
    .fetch_rec_slot (fetch_rec.slot),
    .fetch_rec_ring (fetch_rec.ring),
    .fill_allowed_q (fill_allowed_q),
    .issue_allowed_q(issue_allowed_q)
  );

  assign done_push  = done_event_valid_q && done_hit;
  assign fault_push = fault_found && !done_push;
  assign fill_push  = done_push || fault_push;


  hep_queue_mgr_fill u_fill (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear_all        (clear_all),
    .quiesce_padded   (quiesce_padded),
    .fill_push        (fill_push),
    .fill_push_slot   (done_push ? done_slot : fault_pick),
    .fill_allowed     (fill_allowed_q),
    .slot_start       (start_q),
    .slot_count       (count_q),
    .slot_tag         (tag_q),
    .slot_chunk       (chunk_q),
    .slot_func        (func_q),
    .slot_failed      (failed_q),
    .slot_stale       (stale_q),
    .slot_tagged      (tagged_q),
    .wake_push        (wake_push),
    .prefetch_room    (prefetch_room),
    .line_rd_valid    (line_rd_valid),
    .line_rd          (line_rd),
    .line_data_valid  (line_data_valid),
    .line_data        (line_data),
    .line_rd_q1       (line_rd_q1),
    .line_rd_q2       (line_rd_q2),
    .line_rd_q3       (line_rd_q3),
    .tag_release_valid(tag_release_valid),
    .tag_release      (tag_release),
    .fill_valid       (fill_valid),
    .fill_chunk       (fill_chunk),
    .fill_lanes       (fill_lanes),
    .fill_entry       (fill_entry),
    .fill_slot_q      (fill_slot_q),
    .fill_closing     (fill_closing),
    .fill_keep        (fill_keep),
    .fill_busy        (fill_busy)
  );

  // Prefetch of buffer pages
  // ===========================================================================

  // Each slot's kind is registered on its own, well before the slot fills, so
  // that one flop is selected on the way to the line read request
  logic [READ_SLOTS-1:0] slot_prefetch_q;
  logic                  fill_prefetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_prefetch_q <= '0;
    end else begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        slot_prefetch_q[s] <= func_q[s] != FUNC_W'(PF_FUNC) && ring_q[s] < RING_W'(PAIRS);
      end
    end
  end

  assign fill_prefetch = slot_prefetch_q[fill_slot_q];

  hep_queue_mgr_prefetch u_prefetch (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_all     (clear_all),
    .quiesce_req   (quiesce_req),
    .tx_valid      (tx_prefetch_valid),
    .tx_func       (tx_prefetch_func),
    .tx_buffer     (tx_prefetch_buffer),
    .tx_length     (tx_prefetch_length),
    .fill_valid    (fill_valid),
    .fill_prefetch (fill_prefetch),
    .fill_func     (func_q[fill_slot_q]),
    .fill_lanes    (fill_lanes),
    .fill_entry    (fill_entry),
    .line_rd_q1    (line_rd_q1),
    .line_rd_q2    (line_rd_q2),
    .line_rd_q3    (line_rd_q3),
    .prefetch_room (prefetch_room),
    .prefetch_valid(prefetch_valid),
    .prefetch      (prefetch),
    .prefetch_take (prefetch_take)
  );

  // ===========================================================================
  // Retire queue
  // ===========================================================================

  logic [READ_SLOTS-1:0] slot_parked;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) slot_parked[s] = state_q[s] == S_PARKED;
  end

  hep_queue_mgr_retire u_retire (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_all   (clear_all),
    .slot_parked (slot_parked),
    .ring_q      (ring_q),
    .start_q     (start_q),
    .finish_q    (finish_q),
    .failed_q    (failed_q),
    .fill_slot_q (fill_slot_q),
    .fill_closing(fill_closing),
    .fill_keep   (fill_keep),
    .wake_valid  (wake_valid),
    .wake_ring   (wake_ring),
    .wake_start  (wake_start),
    .wake_push   (wake_push),
    .wake_slot   (wake_slot),
    .retire_valid(retire_valid),
    .retire      (retire),
    .retire_take (retire_take)
  );

  // ===========================================================================
  // Pin releases
  // ===========================================================================

  logic                   unpin_found;
  logic [READ_SLOT_W-1:0] unpin_pick;

  always_comb begin
    unpin_found = 1'b0;
    unpin_pick  = '0;
    for (int s = READ_SLOTS - 1; s >= 0; s--) begin
      if (unpin_q[s]) begin
        unpin_found = 1'b1;
        unpin_pick  = READ_SLOT_W'(s);
      end
    end
  end

  assign unpin_valid  = unpin_found;
  assign unpin.ctx    = XL_CTX_W'(unpin_pick);
  assign unpin.handle = handle_q[unpin_pick];

  // ===========================================================================
  // Slot state
  // ===========================================================================

  // Slot whose tag request is shown, from registers only
  logic [READ_SLOTS-1:0] alloc_shown;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      alloc_shown[s] = alloc_valid && alloc_slot_q == READ_SLOT_W'(s) && state_q[s] == S_ISSUE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q  <= '0;
      pinned_q <= '0;
      unpin_q  <= '0;
      failed_q <= '0;
      tagged_q <= '0;
      halt_q   <= '0;
      for (int s = 0; s < READ_SLOTS; s++) begin
        state_q[s] <= S_FREE;
        ring_q[s]  <= '0;
        func_q[s]  <= '0;
      end
    end else if (clear_all) begin
      stale_q  <= '0;
      pinned_q <= '0;
      unpin_q  <= '0;
      failed_q <= '0;
      tagged_q <= '0;
      halt_q   <= '0;
      for (int s = 0; s < READ_SLOTS; s++) state_q[s] <= S_FREE;
    end else begin
      if (unpin_valid && unpin_take) unpin_q[unpin_pick] <= 1'b0;

      for (int s = 0; s < READ_SLOTS; s++) begin
        logic stop;
        stop = stale_q[s] || quiesce_padded[func_q[s]];

        // Ring kill and function quiesce
        if (kill_valid && ring_q[s] == kill_ring && state_q[s] != S_FREE) begin
          if (state_q[s] == S_PARKED) state_q[s] <= S_FREE;
          else stale_q[s] <= 1'b1;
        end
        if (quiesce_padded[func_q[s]] && state_q[s] != S_FREE && state_q[s] != S_PARKED
            && state_q[s] != S_RETIRE) begin
          stale_q[s] <= 1'b1;
        end

        // Ring stopped on an error. Reads not yet sent take the failed path,
        // so that they still retire in ring order.
        if (halt_valid && ring_q[s] == kill_ring && (state_q[s] == S_RESERVED
            || state_q[s] == S_XREQ || state_q[s] == S_XWAIT || state_q[s] == S_ISSUE)) begin
          halt_q[s] <= 1'b1;
        end

        case (state_q[s])
          S_RESERVED: begin
            if (slot_release && slot_release_id == READ_SLOT_W'(s)) begin
              state_q[s] <= S_FREE;
            end else if (fetch_rec_valid && fetch_rec.slot == READ_SLOT_W'(s)) begin
              if (stale_q[s]) begin
                state_q[s] <= S_FREE;
              end else if (halt_q[s]) begin
                failed_q[s] <= 1'b1;
                state_q[s]  <= S_FAULT;
              end else begin
                state_q[s] <= (fetch_rec.func != FUNC_W'(PF_FUNC)) ? S_XREQ : S_ISSUE;
              end
            end
          end
          S_XREQ: begin
            if (xreq_sent && xreq_slot_q == READ_SLOT_W'(s)) begin
              state_q[s] <= S_XWAIT;
            end else if (stop && !(xreq_valid_q && xreq_slot_q == READ_SLOT_W'(s))) begin
              state_q[s] <= S_FREE;
            end else if (halt_q[s] && !(xreq_valid_q && xreq_slot_q == READ_SLOT_W'(s))) begin
              failed_q[s] <= 1'b1;
              state_q[s]  <= S_FAULT;
            end
          end
          S_XWAIT: begin
            if (xrsp_mine && xrsp_slot == READ_SLOT_W'(s)) begin
              if (xrsp_status_q == XL_OK) begin
                pinned_q[s] <= 1'b1;
                if (stop) begin
                  unpin_q[s]  <= 1'b1;
                  pinned_q[s] <= 1'b0;
                  state_q[s]  <= S_FREE;
                end else if (halt_q[s]) begin
                  unpin_q[s]  <= 1'b1;
                  pinned_q[s] <= 1'b0;
                  failed_q[s] <= 1'b1;
                  state_q[s]  <= S_FAULT;
                end else begin
                  state_q[s] <= S_ISSUE;
                end
              end else if (stop) begin
                state_q[s] <= S_FREE;
              end else begin
                failed_q[s] <= 1'b1;
                state_q[s]  <= S_FAULT;
              end
            end
          end
          S_ISSUE: begin
            // The grant is applied after the case
            if (alloc_refused && alloc_slot_q == READ_SLOT_W'(s)) begin
              // Refused for Bus Master Enable: failed as a read of a
              // disabled function, or dropped if the function is stopping
              unpin_q[s]  <= pinned_q[s];
              pinned_q[s] <= 1'b0;
              failed_q[s] <= !stop;
              state_q[s]  <= stop ? S_FREE : S_FAULT;
            end else if (stop && !(alloc_valid_q && alloc_slot_q == READ_SLOT_W'(s))) begin
              unpin_q[s]  <= pinned_q[s];
              pinned_q[s] <= 1'b0;
              state_q[s]  <= S_FREE;
            end else if ((halt_q[s] || !slot_allowed[s])
                         && !(alloc_valid_q && alloc_slot_q == READ_SLOT_W'(s))) begin
              unpin_q[s]  <= pinned_q[s];
              pinned_q[s] <= 1'b0;
              failed_q[s] <= 1'b1;
              state_q[s]  <= S_FAULT;
            end
          end
          S_FAULT: begin
            if (fault_push && fault_pick == READ_SLOT_W'(s)) state_q[s] <= S_FILL;
          end
          S_ALLOC: begin
            if (done_push && done_slot == READ_SLOT_W'(s)) begin
              failed_q[s] <= done_event_status_q != RD_OK;
              state_q[s]  <= S_FILL;
            end else if (mrd_valid_q && mrd_ready && mrd_slot_q == READ_SLOT_W'(s)) begin
              state_q[s] <= S_ISSUED;
            end
          end
          S_ISSUED: begin
            // The tracker sends no done event once the function is in
            // quiesce, and frees the tag itself.
            if (done_push && done_slot == READ_SLOT_W'(s)) begin
              failed_q[s] <= done_event_status_q != RD_OK;
              state_q[s]  <= S_FILL;
            end else if (quiesce_padded[func_q[s]]) begin
              unpin_q[s]  <= pinned_q[s];
              pinned_q[s] <= 1'b0;
              state_q[s]  <= S_FREE;
            end
          end
          S_FILL: begin
            if (fill_closing && fill_slot_q == READ_SLOT_W'(s)) begin
              unpin_q[s]  <= pinned_q[s];
              pinned_q[s] <= 1'b0;
              tagged_q[s] <= 1'b0;
              state_q[s]  <= fill_keep ? S_RETIRE : S_FREE;
            end
          end
          S_RETIRE: begin
            if (slot_park && slot_event_id == READ_SLOT_W'(s)) state_q[s] <= S_PARKED;
            if (slot_free && slot_event_id == READ_SLOT_W'(s)) state_q[s] <= S_FREE;
          end
          S_PARKED: begin
            if (wake_push && wake_slot == READ_SLOT_W'(s)) state_q[s] <= S_RETIRE;
          end
          default: begin
            if (take_valid_q && take_slot_q == READ_SLOT_W'(s)) begin
              state_q[s]  <= S_RESERVED;
              ring_q[s]   <= take_ring_q;
              func_q[s]   <= take_func_q;
              stale_q[s]  <= 1'b0;
              tagged_q[s] <= 1'b0;
              failed_q[s] <= 1'b0;
              pinned_q[s] <= 1'b0;
              halt_q[s]   <= 1'b0;
            end
          end
        endcase

        if (fetch_rec_valid && fetch_rec.slot == READ_SLOT_W'(s)) begin
          ring_q[s] <= fetch_rec.ring;
          func_q[s] <= fetch_rec.func;
        end

        // Tag grant. A shown request holds its slot in S_ISSUE, where no
        // other transition is taken, so the grant is the last choice and
        // alloc_ready meets only this select.
        if (alloc_shown[s] && alloc_ready) begin
          tagged_q[s] <= 1'b1;
          state_q[s]  <= S_ALLOC;
        end
      end
    end
  end

  // Slot fields without a reset are kept apart from the block above, so that
  // rst_n does not become a load enable of theirs. The tag is taken whenever
  // the request is shown, so that alloc_ready reaches only the state and the
  // tagged flag.
  always_ff @(posedge clk) begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      if (state_q[s] == S_XWAIT && xrsp_mine && xrsp_slot == READ_SLOT_W'(s)
          && xrsp_status_q == XL_OK) begin
        addr_q[s]   <= xrsp_addr_q;
        handle_q[s] <= xrsp_handle_q;
      end

      if (alloc_shown[s]) begin
        tag_q[s] <= alloc_tag;
      end

      if (fetch_rec_valid && fetch_rec.slot == READ_SLOT_W'(s)) begin
        start_q[s]  <= fetch_rec.start;
        finish_q[s] <= fetch_rec.finish;
        count_q[s]  <= fetch_rec.count;
        chunk_q[s]  <= fetch_rec.chunk;
        addr_q[s]   <= fetch_rec.addr;
      end
    end
  end

  // ===========================================================================
  // Read limit of each function
  // ===========================================================================

  logic [READ_SLOTS-1:0] slot_busy;
  logic [READ_SLOTS-1:0] slot_started;
  logic [READ_SLOTS-1:0] slot_waiting;
  logic [ 2**FUNC_W-1:0] func_fast;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      slot_busy[s]    = state_q[s] != S_FREE;
      slot_started[s] = state_q[s] != S_FREE && state_q[s] != S_RESERVED;
      slot_waiting[s] = state_q[s] == S_ALLOC || state_q[s] == S_ISSUED;
    end
  end

  // The limit reads its own copy of the slot functions, which keeps its
  // comparators off the path from the functions into the tag request. The
  // copy has no reset, so that synthesis does not join it with the functions.
  logic [FUNC_W-1:0] limit_func_q[READ_SLOTS];

  always_ff @(posedge clk) begin
    if (!clear_all) begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (fetch_rec_valid && fetch_rec.slot == READ_SLOT_W'(s)) begin
          limit_func_q[s] <= fetch_rec.func;
        end else if (state_q[s] == S_FREE && take_valid_q && take_slot_q == READ_SLOT_W'(s)) begin
          limit_func_q[s] <= take_func_q;
        end
      end
    end
  end

  hep_queue_mgr_func_limit u_func_limit (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear_all      (clear_all),
    .quiesce_req    (quiesce_req),
    .slot_busy      (slot_busy),
    .slot_waiting   (slot_waiting),
    .slot_func      (limit_func_q),
    .take_valid     (take_valid_q),
    .take_func      (take_func_q),
    .grant_valid    (alloc_granted),
    .grant_slot     (alloc_slot_q),
    .done_valid     (done_push),
    .done_slot      (done_slot),
    .limit_reached_q(limit_reached),
    .func_fast      (func_fast)
  );

  // ===========================================================================
  // Activity for the quiesce acknowledge
  // ===========================================================================

  always_comb begin
    func_busy = '0;
    for (int s = 0; s < READ_SLOTS; s++) begin
      if (state_q[s] != S_FREE && state_q[s] != S_PARKED && state_q[s] != S_RETIRE) begin
        func_busy[func_q[s]] = 1'b1;
      end
      if (unpin_q[s]) func_busy[func_q[s]] = 1'b1;
    end
    if (fill_busy) func_busy[func_q[fill_slot_q]] = 1'b1;
  end

endmodule
