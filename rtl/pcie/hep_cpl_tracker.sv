// =============================================================================
// hep_cpl_tracker.sv : read tags, completion buffer and reassembly
// =============================================================================

module hep_cpl_tracker
  import hep_pkg::*;
  import hep_cpl_tracker_pkg::*;
#(
  parameter int TX_TAGS   = CPL_TX_TAGS,
  parameter int DESC_TAGS = 32,
  parameter int WALK_TAGS = 16,
  parameter int TX_LINES  = CPL_TX_LINES,
  parameter int TX_PAIRS  = (TX_LINES + TX_TAGS) / 2,
  parameter int FUNCS     = NUM_FUNC,
  parameter int TIMER_W   = 32
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          tlprx_cpl_valid,
  input  tlp_beat_t                     tlprx_cpl_beat,
  input  cpl_hdr_t                      tlprx_cpl_hdr,
  input  logic                          tlptx_cpl_sent_valid,
  input  logic           [   TAG_W-1:0] tlptx_cpl_sent_tag,
  input  logic                          tlptx_cpl_drop_valid,
  input  logic           [   TAG_W-1:0] tlptx_cpl_drop_tag,
  output logic                          cpl_cfg_err_valid,
  output err_event_t                    cpl_cfg_err,
  output logic                          cpl_cfg_abort_valid,
  output logic                          cpl_cfg_abort_target,
  output logic           [  FUNC_W-1:0] cpl_cfg_abort_func,
  output logic           [NUM_FUNC-1:0] cpl_cfg_outstanding,
  input  func_ctrl_t                    cfg_func_ctrl,
  output logic           [NUM_FUNC-1:0] cpl_cfg_quiesce_ack,
  output logic           [NUM_FUNC-1:0] cpl_cfg_reset_ack,
  input  logic                          client_cpl_alloc_valid  [NUM_CPL_CLIENTS],
  input  tag_alloc_req_t                client_cpl_alloc        [NUM_CPL_CLIENTS],
  output logic                          cpl_client_alloc_ready  [NUM_CPL_CLIENTS],
  output logic           [   TAG_W-1:0] cpl_client_alloc_tag    [NUM_CPL_CLIENTS],
  output logic                          cpl_client_done_valid   [NUM_CPL_CLIENTS],
  output read_done_t                    cpl_client_done         [NUM_CPL_CLIENTS],
  input  logic                          client_cpl_rd_valid     [NUM_CPL_CLIENTS],
  input  cpl_rd_req_t                   client_cpl_rd           [NUM_CPL_CLIENTS],
  output logic                          cpl_client_rd_data_valid[NUM_CPL_CLIENTS],
  output logic           [  DATA_W-1:0] cpl_client_rd_data      [NUM_CPL_CLIENTS],
  input  logic                          client_cpl_release_valid[NUM_CPL_CLIENTS],
  input  logic           [   TAG_W-1:0] client_cpl_release_tag  [NUM_CPL_CLIENTS],
  input  reg_req_t                      mmio_reg_req,
  input  logic                          mmio_reg_req_valid,
  output logic                          reg_mmio_rsp_valid,
  output reg_rsp_t                      reg_mmio_rsp
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // Tags are split by client so that no client can starve another. TX lines
  // are allocated in pairs (even line in bank 0, odd line in bank 1) so that
  // the two lines a completion beat can finish land in different banks. A
  // read with an odd line count wastes one line, and at most TX_TAGS reads
  // are in flight, so the TX banks hold the 384-line share plus that waste.
  // The defaults are the shipped sizes, and the formal harness reduces them.

  localparam int TAGS = TX_TAGS + DESC_TAGS + WALK_TAGS;
  localparam int INDEX_W = $clog2(TAGS);
  localparam int TX_PAIR_W = $clog2(TX_PAIRS);
  localparam int TX_FREE_W = $clog2(TX_LINES + 1);
  localparam int WALK_TAG_BASE = TX_TAGS + DESC_TAGS;
  localparam int TX_TAG_W = $clog2(TX_TAGS);
  localparam int COUNT_W = 8;
  localparam int DONE_DELAY = 4;

  // Tag number to its table entry. Only tags below TAGS are ever granted, so
  // the clamp changes nothing for them and keeps any other value inside.
  function automatic logic [INDEX_W-1:0] tag_index(logic [TAG_W-1:0] tag);
    return (tag < TAG_W'(TAGS)) ? INDEX_W'(tag) : '0;
  endfunction

  // ===========================================================================
  // Tag state
  // ===========================================================================

  cpl_tag_state_t                 tag_q           [TAGS];
  logic           [     TAGS-1:0] tag_free_q;
  logic           [     TAGS-1:0] quarantine_q;
  logic           [     TAGS-1:0] tag_expecting;
  logic           [     TAGS-1:0] tag_waiting;
  logic           [     TAGS-1:0] tag_quiesce;
  logic           [  TIMER_W-1:0] timeout_q;
  logic                           pf_reset;
  logic           [2**FUNC_W-1:0] quiesce_by_func;

  // The request vector is widened to every value of a function field
  assign pf_reset        = cfg_func_ctrl.reset_req[PF_FUNC];
  assign quiesce_by_func = (2 ** FUNC_W)'(cfg_func_ctrl.quiesce_req);

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      tag_expecting[t] = tag_q[t].allocated && tag_q[t].expecting;
      tag_waiting[t]   = tag_expecting[t] && tag_q[t].sent;
      tag_quiesce[t]   = quiesce_by_func[tag_q[t].func];
    end
  end

  // ===========================================================================
  // Sent and drop notices from egress
  // ===========================================================================
  // The notices are decoded into one-hot registers before they reach the tag
  // entries, so a notice takes effect two cycles after it arrives. A
  // completion looked up before then finds its read not sent yet, which
  // cannot happen on a link because the completion needs a round trip.

  logic [TAGS-1:0] sent_select_q;
  logic [TAGS-1:0] drop_select_q;
  logic [TAGS-1:0] sent_take;
  logic [TAGS-1:0] drop_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_select_q <= '0;
      drop_select_q <= '0;
    end else begin
      sent_select_q <= TAGS'((2 ** TAG_W)'(tlptx_cpl_sent_valid) << tlptx_cpl_sent_tag);
      drop_select_q <= TAGS'((2 ** TAG_W)'(tlptx_cpl_drop_valid) << tlptx_cpl_drop_tag);
    end
  end

  // A notice counts only for a read that is still unsent, and any other is
  // ignored. In a PF reset a sent notice of an allocated tag still counts, so
  // that a read that left as the reset came is taken into quarantine.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      sent_take[t] = sent_select_q[t] && tag_q[t].allocated
                   && (pf_reset || (tag_q[t].expecting && !tag_q[t].sent));
      drop_take[t] = drop_select_q[t] && !pf_reset && tag_expecting[t] && !tag_q[t].sent;
    end
  end

  // ===========================================================================
  // Allocation and the TX share
  // ===========================================================================

  logic                  alloc_grant   [NUM_CPL_CLIENTS];
  logic [      TAGS-1:0] alloc_select  [NUM_CPL_CLIENTS];
  logic                  retire_any;
  logic [   INDEX_W-1:0] retire_tag;
  logic [   TX_TAGS-1:0] tx_pairs_held;
  logic                  tx_back;
  logic [     TAG_W-1:0] tx_back_tag;
  logic                  tx_release;
  logic [     TAG_W-1:0] lookup_tag    [              2];
  logic [CPL_SLOT_W-1:0] lookup_slot   [              2];
  logic [ TX_PAIR_W-1:0] lookup_pair   [              2];
  logic [     TAG_W-1:0] read_tag;
  logic [ TX_PAIR_W-1:0] read_pairs    [ CPL_PAIR_SLOTS];
  logic [ TX_FREE_W-1:0] tx_free_lines;

  assign tx_release = client_cpl_release_valid[CPL_CLIENT_DMA_TX] && !pf_reset;

  hep_cpl_tracker_alloc #(
    .TX_TAGS  (TX_TAGS),
    .DESC_TAGS(DESC_TAGS),
    .WALK_TAGS(WALK_TAGS),
    .TX_PAIRS (TX_PAIRS),
    .TX_LINES (TX_LINES)
  ) u_alloc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pf_reset            (pf_reset),
    .tag_free_i          (tag_free_q),
    .client_alloc_valid_i(client_cpl_alloc_valid),
    .client_alloc_i      (client_cpl_alloc),
    .alloc_ready_o       (cpl_client_alloc_ready),
    .alloc_grant_o       (alloc_grant),
    .alloc_tag_o         (cpl_client_alloc_tag),
    .alloc_select_o      (alloc_select),
    .tx_release_i        (tx_release),
    .tx_release_tag_i    (client_cpl_release_tag[CPL_CLIENT_DMA_TX]),
    .tx_pairs_held_o     (tx_pairs_held),
    .tx_pairs_back_o     (tx_back),
    .tx_pairs_back_tag_o (tx_back_tag),
    .lookup_tag_i        (lookup_tag),
    .lookup_slot_i       (lookup_slot),
    .lookup_pair_o       (lookup_pair),
    .read_tag_i          (read_tag),
    .read_pairs_o        (read_pairs),
    .tx_free_lines_o     (tx_free_lines)
  );

  // ===========================================================================
  // Completion intake
  // ===========================================================================

  logic                             in_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  tlp_beat_t                        in_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             sop;
  logic           [      TAG_W-1:0] hdr_tag;
  logic           [       TAGS-1:0] hdr_select;
  cpl_tag_state_t                   hdr_state;
  logic                             hdr_tag_ok;
  logic                             cpl_accept;
  logic                             cpl_unexpected;
  logic                             hdr_malformed;
  logic                             hdr_error_status;
  logic                             hdr_poisoned;
  read_status_e                     sop_error_status;
  logic                             hdr_finishes;
  logic           [CPL_BYTES_W-1:0] hdr_total;
  logic           [CPL_BYTES_W-1:0] hdr_received_next;
  logic           [            6:0] hdr_start_low;
  logic           [            9:0] hdr_dw_addr;
  logic           [            3:0] hdr_lines;
  logic                             sop_finish;
  logic                             done_ready;
  logic           [      TAG_W-1:0] done_ready_tag;
  read_status_e                     done_ready_status;

  // The entry of the completion's tag, as an AND-OR over its decoded tag
  always_comb begin
    hdr_state = '0;
    for (int t = 0; t < TAGS; t++) begin
      hdr_state = hdr_state | (hdr_select[t] ? tag_q[t] : '0);
    end
  end

  hep_cpl_tracker_intake #(
    .TAGS      (TAGS),
    .DONE_DELAY(DONE_DELAY)
  ) u_intake (
    .clk                (clk),
    .rst_n              (rst_n),
    .flush_i            (pf_reset),
    .tlprx_cpl_valid    (tlprx_cpl_valid),
    .tlprx_cpl_beat     (tlprx_cpl_beat),
    .tlprx_cpl_hdr      (tlprx_cpl_hdr),
    .beat_valid_o       (in_valid),
    .beat_o             (in_beat),
    .sop_o              (sop),
    .hdr_tag_o          (hdr_tag),
    .hdr_select_o       (hdr_select),
    .hdr_state_i        (hdr_state),
    .hdr_tag_ok_o       (hdr_tag_ok),
    .accept_o           (cpl_accept),
    .unexpected_o       (cpl_unexpected),
    .malformed_o        (hdr_malformed),
    .error_status_o     (hdr_error_status),
    .poisoned_o         (hdr_poisoned),
    .error_read_status_o(sop_error_status),
    .finishes_o         (hdr_finishes),
    .total_o            (hdr_total),
    .received_next_o    (hdr_received_next),
    .start_low_o        (hdr_start_low),
    .dw_addr_o          (hdr_dw_addr),
    .lines_o            (hdr_lines),
    .finish_start_o     (sop_finish),
    .finish_valid_o     (done_ready),
    .finish_tag_o       (done_ready_tag),
    .finish_status_o    (done_ready_status)
  );

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  logic [TAG_W-1:0] finish_tag;
  logic [     63:0] walk_qword;

  hep_cpl_tracker_buffer #(
    .TX_TAGS  (TX_TAGS),
    .DESC_TAGS(DESC_TAGS),
    .WALK_TAGS(WALK_TAGS),
    .TX_PAIRS (TX_PAIRS)
  ) u_buffer (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .beat_valid_i            (in_valid),
    .beat_i                  (in_beat),
    .write_lines_i           (cpl_accept && hdr_state.client != CPL_CLIENT_XLATE),
    .write_walk_i            (cpl_accept && hdr_state.client == CPL_CLIENT_XLATE),
    .tag_i                   (hdr_tag),
    .dw_addr_i               (hdr_dw_addr),
    .lines_i                 (hdr_lines),
    .lookup_tag_o            (lookup_tag),
    .lookup_slot_o           (lookup_slot),
    .lookup_pair_i           (lookup_pair),
    .read_tag_o              (read_tag),
    .read_pairs_i            (read_pairs),
    .client_cpl_rd_valid     (client_cpl_rd_valid),
    .client_cpl_rd           (client_cpl_rd),
    .cpl_client_rd_data_valid(cpl_client_rd_data_valid),
    .cpl_client_rd_data      (cpl_client_rd_data),
    .walk_tag_i              (finish_tag),
    .walk_qword_o            (walk_qword)
  );

  // ===========================================================================
  // Timeout and quarantine sweep
  // ===========================================================================
  // A read that has left and still expects data times out once its age,
  // counted from its sent notice, reaches CPL_TIMEOUT. A read that has not
  // left never times out, because egress either sends it or drops it.
  // A timed-out tag is stamped again and stays out of the pool until one
  // more CPL_TIMEOUT has passed, so a late completion finds it not expecting
  // and is dropped as unexpected. The sweep never waits for the finish slot.
  // A timeout takes it, and a completion's finish in the same cycle is held
  // for the next cycle.

  logic [INDEX_W-1:0] sweep_tag_q;
  logic [   TAGS-1:0] stamp_tags;
  logic               sweep_aged;
  logic               sweep_expired;
  logic               sweep_take;
  logic               quarantine_end;

  // A PF reset stamps every tag not yet in quarantine, which covers a read
  // granted or loading in the reset without its sent notice. The grant is
  // kept off the stamps because it arrives late in the cycle, and the stamp
  // of a tag outside quarantine is written again before it is used.
  assign stamp_tags = sent_take | (pf_reset ? ~quarantine_q : '0);

  hep_cpl_tracker_sweep #(
    .TAGS   (TAGS),
    .TIMER_W(TIMER_W)
  ) u_sweep (
    .clk         (clk),
    .rst_n       (rst_n),
    .pf_reset    (pf_reset),
    .waiting_i   (tag_waiting),
    .quarantine_i(quarantine_q),
    .stamp_i     (stamp_tags),
    .take_i      (sweep_take),
    .timeout_i   (timeout_q),
    .sweep_tag_o (sweep_tag_q),
    .aged_o      (sweep_aged)
  );

  // The tag may have finished since it was sampled, so it is checked again
  assign sweep_expired  = sweep_aged && tag_waiting[sweep_tag_q] && !(sop && hdr_select[sweep_tag_q]);
  assign sweep_take = sweep_expired;
  assign quarantine_end = sweep_aged && quarantine_q[sweep_tag_q];

  // ===========================================================================
  // Done events
  // ===========================================================================
  // The queue manager drops its reads of a function in quiesce at once, so
  // those tags get no done event and the tracker frees them at their last
  // completion or timeout. TX and walk reads still report, and their clients
  // release them as usual.

  // Finish slot order: timeout, held finish, deferred finish, completion. A
  // completion's finish that loses the slot is held and sent in the next
  // cycle, because a timeout takes the slot at most every other cycle. One
  // that finds the hold full is deferred on its tag, with the status kept in
  // the tag state. The lowest deferred tag is picked into a register a cycle
  // ahead, and sent in the first cycle without a timeout or a held finish.

  logic                         finish_now;
  read_status_e                 finish_status;
  logic         [  INDEX_W-1:0] finish_index;
  logic                         finish_orphan;
  logic                         finish_hold_q;
  logic         [    TAG_W-1:0] finish_hold_tag_q;
  read_status_e                 finish_hold_status_q;
  logic                         hold_take;
  logic                         deferred_take;
  logic                         done_displaced;
  logic                         done_held;
  logic                         done_deferred;
  logic         [  INDEX_W-1:0] done_ready_index;

  // Deferred tags, and the next to offer: the lowest other than the one on
  // offer now, or that one again when it is the only one. The choice does
  // not wait for the slot decision, so a tag sent now may be offered once
  // more, and is then found no longer deferred.
  logic         [     TAGS-1:0] deferred_tags;
  logic         [  INDEX_W-1:0] deferred_pick_q;
  logic                         deferred_pick_valid_q;
  logic         [TAG_INDEX_W:0] deferred_first;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      deferred_tags[t] = tag_q[t].deferred;
    end
  end

  assign deferred_first = next_pick(
    NUM_TAGS'(deferred_tags), deferred_pick_valid_q, TAG_INDEX_W'(deferred_pick_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_pick_valid_q <= 1'b0;
      deferred_pick_q       <= '0;
    end else begin
      deferred_pick_valid_q <= deferred_first[TAG_INDEX_W] && !pf_reset;
      deferred_pick_q       <= INDEX_W'(deferred_first[TAG_INDEX_W-1:0]);
    end
  end

  assign done_ready_index = tag_index(done_ready_tag);
  assign hold_take = finish_hold_q && !sweep_take;
  assign deferred_take    = deferred_pick_valid_q && tag_q[deferred_pick_q].deferred && !sweep_take
                          && !finish_hold_q;
  assign done_displaced = done_ready && (sweep_take || hold_take || deferred_take);
  assign done_held = done_displaced && (!finish_hold_q || hold_take);
  assign done_deferred = done_displaced && !done_held;

  // A PF reset drops a held finish with the rest in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_hold_q <= 1'b0;
    end else if (pf_reset) begin
      finish_hold_q <= 1'b0;
    end else begin
      finish_hold_q <= done_held || (finish_hold_q && !hold_take);
    end
  end

  always_ff @(posedge clk) begin
    if (done_held) begin
      finish_hold_tag_q    <= done_ready_tag;
      finish_hold_status_q <= done_ready_status;
    end
  end

  always_comb begin
    finish_now    = 1'b0;
    finish_tag    = '0;
    finish_status = RD_OK;
    if (sweep_take) begin
      finish_now    = 1'b1;
      finish_tag    = TAG_W'(sweep_tag_q);
      finish_status = RD_TIMEOUT;
    end else if (finish_hold_q) begin
      finish_now    = 1'b1;
      finish_tag    = finish_hold_tag_q;
      finish_status = finish_hold_status_q;
    end else if (deferred_take) begin
      finish_now    = 1'b1;
      finish_tag    = TAG_W'(deferred_pick_q);
      finish_status = tag_q[deferred_pick_q].status;
    end else if (done_ready) begin
      finish_now    = 1'b1;
      finish_tag    = done_ready_tag;
      finish_status = done_ready_status;
    end
  end

  assign finish_index = tag_index(finish_tag);

  // The orphan check and the decode of the finished tag are made for each
  // source from its register, and the slot order picks among them last, to
  // keep the timeout decision off the table lookups.
  function automatic logic orphan_of(logic [FUNC_W-1:0] func, cpl_client_e client,
                                     logic [2**FUNC_W-1:0] quiesce);
    return quiesce[func] && client == CPL_CLIENT_QMGR;
  endfunction

  logic [INDEX_W-1:0] hold_index;
  logic               take_hold;
  logic               take_ready;
  logic [   TAGS-1:0] finish_at;

  assign hold_index = tag_index(finish_hold_tag_q);
  assign take_hold  = !sweep_take && finish_hold_q;
  assign take_ready = !sweep_take && !finish_hold_q && !deferred_take && done_ready;

  cpl_client_e              finish_client;
  logic        [FUNC_W-1:0] finish_func;

  always_comb begin
    if (sweep_take) begin
      finish_client = tag_q[sweep_tag_q].client;
      finish_func   = tag_q[sweep_tag_q].func;
      finish_orphan = orphan_of(tag_q[sweep_tag_q].func, finish_client, quiesce_by_func);
    end else if (finish_hold_q) begin
      finish_client = tag_q[hold_index].client;
      finish_func   = tag_q[hold_index].func;
      finish_orphan = orphan_of(tag_q[hold_index].func, finish_client, quiesce_by_func);
    end else if (deferred_take) begin
      finish_client = tag_q[deferred_pick_q].client;
      finish_func   = tag_q[deferred_pick_q].func;
      finish_orphan = orphan_of(tag_q[deferred_pick_q].func, finish_client, quiesce_by_func);
    end else begin
      finish_client = tag_q[done_ready_index].client;
      finish_func   = tag_q[done_ready_index].func;
      finish_orphan = orphan_of(tag_q[done_ready_index].func, finish_client, quiesce_by_func);
    end
  end

  always_comb begin
    finish_at = '0;
    finish_at = finish_at | (sweep_take ? TAGS'(1) << sweep_tag_q : '0);
    finish_at = finish_at | (take_hold ? TAGS'(1) << hold_index : '0);
    finish_at = finish_at | (deferred_take ? TAGS'(1) << deferred_pick_q : '0);
    finish_at = finish_at | (take_ready ? TAGS'(1) << done_ready_index : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        cpl_client_done_valid[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        cpl_client_done_valid[c] <= 1'b0;
      end
      if (finish_now && !finish_orphan && !pf_reset) begin
        cpl_client_done_valid[finish_client] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      cpl_client_done[c].tag         <= finish_tag;
      cpl_client_done[c].status      <= finish_status;
      cpl_client_done[c].first_qword <= (finish_tag >= TAG_W'(WALK_TAG_BASE)) ? walk_qword : '0;
    end
  end

  // ===========================================================================
  // Retirement
  // ===========================================================================
  // A tag retires when no completion is expected and either its client has
  // released it or it is an orphan. One retires a cycle, found by a scan of
  // its own, because retirement is not on any critical path. Retirement
  // returns the lines of the tag, and the tag itself once its quarantine is
  // over. A tag that the scan and the return of its pairs retire together
  // is written twice with the same values.

  logic [INDEX_W-1:0] retire_scan_q;
  logic               retire_quarantined;
  logic [   TAGS-1:0] report_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_scan_q <= '0;
    end else begin
      retire_scan_q <= (retire_scan_q == INDEX_W'(TAGS - 1)) ? '0 : retire_scan_q + 1'b1;
    end
  end

  // A TX tag retires once its line pairs are back in the free list
  logic retire_pairs_held;

  assign retire_pairs_held = retire_tag < INDEX_W'(TX_TAGS) && tx_pairs_held[TX_TAG_W'(retire_tag)];

  assign retire_tag = retire_scan_q;
  assign retire_any = !pf_reset && tag_q[retire_tag].allocated && !tag_q[retire_tag].expecting
                    && (tag_q[retire_tag].released || tag_q[retire_tag].orphan)
                    && !tag_q[retire_tag].finishing && !report_held_q[retire_tag]
                    && !retire_pairs_held;
  assign retire_quarantined = quarantine_q[retire_tag]
                            && !(quarantine_end && sweep_tag_q == retire_tag);

  // A TX tag also retires in the cycle after its last line pair is back in
  // the free list. TX reads reuse their tags at the rate of the link, and a
  // wait for the scan, up to a whole round of it, would idle the tags.
  logic               back_valid_q;
  logic [INDEX_W-1:0] back_tag_q;
  logic               back_retire;
  logic               back_quarantined;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_q <= 1'b0;
      back_tag_q   <= '0;
    end else begin
      back_valid_q <= tx_back;
      back_tag_q   <= tag_index(tx_back_tag);
    end
  end

  assign back_retire = back_valid_q && !pf_reset && tag_q[back_tag_q].allocated
                     && !tag_q[back_tag_q].expecting
                     && (tag_q[back_tag_q].released || tag_q[back_tag_q].orphan)
                     && !tag_q[back_tag_q].finishing && !report_held_q[back_tag_q];
  assign back_quarantined = quarantine_q[back_tag_q]
                          && !(quarantine_end && sweep_tag_q == back_tag_q);

  // ===========================================================================
  // Tag state updates
  // ===========================================================================

  // A grant loads its tag entry in the next cycle, because the request
  // arrives late and the entries are many. The tag leaves the pool at once,
  // and no completion can find it before its read has been issued. A grant
  // in a PF reset cycle loads a read that the reset has ended.
  logic                      alloc_pending_q[NUM_CPL_CLIENTS];
  logic                      alloc_ended_q  [NUM_CPL_CLIENTS];
  tag_alloc_req_t            alloc_request_q[NUM_CPL_CLIENTS];
  logic           [TAGS-1:0] alloc_target_q [NUM_CPL_CLIENTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        alloc_pending_q[c] <= 1'b0;
        alloc_ended_q[c]   <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        alloc_pending_q[c] <= alloc_grant[c];
        alloc_ended_q[c]   <= pf_reset;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      if (alloc_grant[c]) begin
        alloc_request_q[c] <= client_cpl_alloc[c];
        alloc_target_q[c]  <= alloc_select[c];
      end
    end
  end

  logic release_event[NUM_CPL_CLIENTS];

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      release_event[c] = client_cpl_release_valid[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_q   <= '1;
      quarantine_q <= '0;
      for (int t = 0; t < TAGS; t++) begin
        tag_q[t] <= '0;
      end
    end else if (pf_reset) begin
      // An allocated tag ends its read and is released, so that it retires
      // once its TX pairs are back. A read that has left and still expects
      // data is taken into quarantine, as is one whose sent notice comes in
      // the reset, and a tag in quarantine stays there. A read that never
      // left is freed without quarantine. A tag granted in the first cycle of
      // the reset, while the ready was still up, is taken as a read in
      // flight, because its client may have issued it.
      for (int t = 0; t < TAGS; t++) begin
        if (tag_q[t].allocated) begin
          tag_q[t].expecting <= 1'b0;
          tag_q[t].released  <= 1'b1;
          tag_q[t].finishing <= 1'b0;
          tag_q[t].deferred  <= 1'b0;
          tag_free_q[t]      <= 1'b0;
          if (tag_waiting[t] || sent_take[t]) begin
            quarantine_q[t] <= 1'b1;
          end
        end else begin
          tag_q[t]      <= '0;
          tag_free_q[t] <= !quarantine_q[t];
        end
      end
      for (int t = 0; t < TAGS; t++) begin
        for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
          if (alloc_grant[c] && alloc_select[c][t]) begin
            tag_free_q[t]   <= 1'b0;
            quarantine_q[t] <= 1'b1;
          end
          if (alloc_pending_q[c] && alloc_target_q[c][t]) begin
            tag_free_q[t]      <= 1'b0;
            quarantine_q[t]    <= 1'b1;
            tag_q[t]           <= '0;
            tag_q[t].allocated <= 1'b1;
            tag_q[t].released  <= 1'b1;
            tag_q[t].client    <= cpl_client_e'(c);
            tag_q[t].status    <= RD_OK;
          end
        end
      end
    end else begin
      // Completion accounting at the sop
      for (int t = 0; t < TAGS; t++) begin
        if (sop && hdr_tag_ok && hdr_select[t]) begin
          if (hdr_error_status || hdr_malformed) begin
            tag_q[t].expecting <= 1'b0;
            tag_q[t].status    <= sop_error_status;
          end else begin
            tag_q[t].started   <= 1'b1;
            tag_q[t].total     <= hdr_total;
            tag_q[t].start_low <= hdr_start_low;
            tag_q[t].received  <= hdr_received_next;
            if (hdr_poisoned) begin
              tag_q[t].status <= RD_POISON;
            end
            if (hdr_finishes) begin
              tag_q[t].expecting <= 1'b0;
            end
          end
        end

        // A read between its last completion and its done event
        if (sop_finish && hdr_select[t]) begin
          tag_q[t].finishing <= 1'b1;
        end
      end

      // Read sent, or withdrawn by egress. A withdrawn read is finished
      // through the deferred finishes, which hold one per tag, so its done
      // waits for a free slot and is never lost. It never reaches the sweep,
      // so it gets no timeout report and no quarantine.
      for (int t = 0; t < TAGS; t++) begin
        if (sent_take[t]) begin
          tag_q[t].sent <= 1'b1;
        end
        if (drop_take[t]) begin
          tag_q[t].expecting <= 1'b0;
          tag_q[t].status    <= RD_WITHDRAWN;
          tag_q[t].finishing <= 1'b1;
          tag_q[t].deferred  <= 1'b1;
        end
      end

      // Timeout
      if (sweep_take) begin
        tag_q[sweep_tag_q].expecting <= 1'b0;
        tag_q[sweep_tag_q].status    <= RD_TIMEOUT;
        quarantine_q[sweep_tag_q]    <= 1'b1;
      end

      // End of quarantine, with the tag freed if it has retired already
      if (quarantine_end) begin
        quarantine_q[sweep_tag_q] <= 1'b0;
        if (!tag_q[sweep_tag_q].allocated) begin
          tag_free_q[sweep_tag_q] <= 1'b1;
        end
      end

      // Finish displaced while the hold is full
      if (done_deferred) begin
        tag_q[done_ready_index].deferred <= 1'b1;
      end

      // Done sent, or orphaned by a quiesce of the function
      for (int t = 0; t < TAGS; t++) begin
        if (finish_at[t]) begin
          tag_q[t].finishing <= 1'b0;
          tag_q[t].deferred  <= 1'b0;
          if (finish_orphan) begin
            tag_q[t].orphan <= 1'b1;
          end else begin
            tag_q[t].done_sent <= 1'b1;
          end
        end
      end

      // A descriptor read in flight of a quiescing function gets no done event
      for (int t = 0; t < TAGS; t++) begin
        if (tag_q[t].allocated && !tag_q[t].done_sent && tag_q[t].client == CPL_CLIENT_QMGR
            && tag_quiesce[t]) begin
          tag_q[t].orphan <= 1'b1;
        end
      end

      // Release by the client
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        if (release_event[c]) begin
          tag_q[tag_index(client_cpl_release_tag[c])].released <= 1'b1;
        end
      end

      // Retirement
      if (retire_any) begin
        tag_q[retire_tag].allocated <= 1'b0;
        tag_free_q[retire_tag]      <= !retire_quarantined;
      end
      if (back_retire) begin
        tag_q[back_tag_q].allocated <= 1'b0;
        tag_free_q[back_tag_q]      <= !back_quarantined;
      end

      // Allocation, last because the grant comes late in the cycle. No other
      // update touches a tag that is in the pool or loading.
      for (int t = 0; t < TAGS; t++) begin
        for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
          if (alloc_grant[c] && alloc_select[c][t]) begin
            tag_free_q[t] <= 1'b0;
          end
          if (alloc_pending_q[c] && alloc_target_q[c][t]) begin
            tag_q[t]           <= '0;
            tag_q[t].allocated <= 1'b1;
            tag_q[t].expecting <= !alloc_ended_q[c];
            tag_q[t].released  <= alloc_ended_q[c];
            tag_q[t].client    <= cpl_client_e'(c);
            tag_q[t].func      <= alloc_request_q[c].func;
            tag_q[t].lines     <= alloc_request_q[c].lines;
            tag_q[t].status    <= RD_OK;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Per-function outstanding reads
  // ===========================================================================

  logic [COUNT_W-1:0] outstanding_q[          FUNCS];
  logic               count_grant  [NUM_CPL_CLIENTS];
  logic [ FUNC_W-1:0] count_func   [NUM_CPL_CLIENTS];

  // A grant that a PF reset ended is not counted
  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      count_grant[c] = alloc_pending_q[c] && !alloc_ended_q[c];
      count_func[c]  = alloc_request_q[c].func;
    end
  end

  hep_cpl_tracker_outstanding #(
    .FUNCS  (FUNCS),
    .COUNT_W(COUNT_W)
  ) u_outstanding (
    .clk                (clk),
    .rst_n              (rst_n),
    .pf_reset           (pf_reset),
    .cfg_func_ctrl      (cfg_func_ctrl),
    .grant_i            (count_grant),
    .grant_func_i       (count_func),
    .finish_i           (finish_now),
    .finish_func_i      (finish_func),
    .outstanding_o      (outstanding_q),
    .cpl_cfg_outstanding(cpl_cfg_outstanding),
    .cpl_cfg_quiesce_ack(cpl_cfg_quiesce_ack),
    .cpl_cfg_reset_ack  (cpl_cfg_reset_ack)
  );

  // ===========================================================================
  // Errors and aborts to configuration space
  // ===========================================================================

  logic              cpl_error;
  logic              cpl_malformed;
  logic              cpl_poisoned;
  logic              cpl_abort;
  logic              cpl_func_open;
  logic              held_report;
  logic [FUNC_W-1:0] tag_func      [TAGS];

  // A completion to a read of a function in reset is discarded without a
  // poisoned report or a Status bit, because the function's registers may be
  // cleared before the report would reach them. The check is an AND-OR over
  // the decoded tag, beside the lookup of the tag entry rather than after it.
  assign cpl_func_open = !(|(hdr_select & tag_quiesce));
  assign cpl_malformed = sop && hdr_tag_ok && hdr_malformed;
  assign cpl_poisoned  = cpl_accept && hdr_poisoned && cpl_func_open;
  assign cpl_abort     = sop && hdr_tag_ok && hdr_error_status && cpl_func_open;
  assign cpl_error     = cpl_unexpected || cpl_malformed || cpl_poisoned;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      tag_func[t] = tag_q[t].func;
    end
  end

  hep_cpl_tracker_report #(
    .TAGS(TAGS)
  ) u_report (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pf_reset            (pf_reset),
    .unexpected_i        (cpl_unexpected),
    .malformed_i         (cpl_malformed),
    .poisoned_i          (cpl_poisoned),
    .abort_i             (cpl_abort),
    .abort_target_i      (sop_error_status == RD_CA),
    .cpl_func_i          (hdr_state.func),
    .header_i            (in_beat.data[127:0]),
    .timeout_i           (sweep_take),
    .timeout_tag_i       (sweep_tag_q),
    .tag_func_i          (tag_func),
    .report_held_o       (report_held_q),
    .held_report_o       (held_report),
    .cpl_cfg_err_valid   (cpl_cfg_err_valid),
    .cpl_cfg_err         (cpl_cfg_err),
    .cpl_cfg_abort_valid (cpl_cfg_abort_valid),
    .cpl_cfg_abort_target(cpl_cfg_abort_target),
    .cpl_cfg_abort_func  (cpl_cfg_abort_func)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  hep_cpl_tracker_regs #(
    .TAGS   (TAGS),
    .TIMER_W(TIMER_W)
  ) u_regs (
    .clk               (clk),
    .rst_n             (rst_n),
    .pf_reset          (pf_reset),
    .tag_free_i        (tag_free_q),
    .unexpected_i      (cpl_unexpected),
    .timeout_o         (timeout_q),
    .mmio_reg_req      (mmio_reg_req),
    .mmio_reg_req_valid(mmio_reg_req_valid),
    .reg_mmio_rsp_valid(reg_mmio_rsp_valid),
    .reg_mmio_rsp      (reg_mmio_rsp)
  );

endmodule
