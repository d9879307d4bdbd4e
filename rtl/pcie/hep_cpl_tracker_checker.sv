// =============================================================================
// hep_cpl_tracker_checker.sv : tag reuse, done events and buffer budget
// =============================================================================

module hep_cpl_tracker_checker
  import hep_pkg::*;
  import hep_cpl_tracker_pkg::*;
#(
  parameter int TAGS     = NUM_TAGS,
  parameter int TX_LINES = CPL_TX_LINES,
  parameter int TX_PAIRS = (TX_LINES + CPL_TX_TAGS) / 2,
  parameter int FUNCS    = NUM_FUNC,
  parameter int COUNT_W  = 8
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic           [   TAGS-1:0] tag_free_q,
  input logic                         alloc_valid     [NUM_CPL_CLIENTS],
  input tag_alloc_req_t               alloc           [NUM_CPL_CLIENTS],
  input logic                         alloc_ready     [NUM_CPL_CLIENTS],
  input logic           [  TAG_W-1:0] alloc_tag       [NUM_CPL_CLIENTS],
  input logic                         pf_reset,
  input logic                         finish_now,
  input logic           [ FUNC_W-1:0] finish_func,
  input logic           [COUNT_W-1:0] outstanding     [          FUNCS],
  input logic                         finish_done_sent,
  input logic                         finish_expecting,
  input read_status_e                 finish_status,
  input logic                         finish_sent,
  input logic                         sweep_take,
  input logic           [TAG_INDEX_W-1:0] sweep_tag,
  input logic                         sweep_sent,
  input logic           [   TAGS-1:0] sent_take,
  input logic           [   TAGS-1:0] drop_take,
  input logic                         notice_sent_valid,
  input logic           [  TAG_W-1:0] notice_sent_tag,
  input logic                         notice_drop_valid,
  input logic           [  TAG_W-1:0] notice_drop_tag,
  input logic                         cpl_error,
  input logic           [        3:0] cpl_outcome,
  input logic                         err_valid,
  input logic           [   TAGS-1:0] report_held,
  input cpl_tag_state_t               tag_state       [           TAGS],
  input logic                         error_event,
  input logic                         deferred_any,
  input logic                         retire_any,
  input logic                         retire_expecting,
  input logic                         retire_held,
  input logic                         back_retire,
  input logic                         back_valid,
  input logic                         back_tx,
  input logic                         back_allocated,
  input logic                         back_released,
  input logic                         back_orphan,
  input logic                         back_expecting,
  input logic                         back_held,
  input logic           [       15:0] tx_free_lines,
  input logic                         tx_tags_free,
  input logic                         pairs_settled,
  input logic           [       15:0] pair_count,
  input logic           [       15:0] stage_count
);

  // Tag flags and counts padded to every tag and function number
  localparam int TAG_SPAN = 2 ** TAG_INDEX_W;
  localparam int FUNC_SPAN = 2 ** FUNC_W;

  logic [TAG_SPAN-1:0] free_view;
  logic [ COUNT_W-1:0] outstanding_view[FUNC_SPAN];

  assign free_view = TAG_SPAN'(tag_free_q);

  for (genvar f = 0; f < FUNC_SPAN; f++) begin : g_count_view
    if (f < FUNCS) begin : g_count
      assign outstanding_view[f] = outstanding[f];
    end else begin : g_none
      assign outstanding_view[f] = '0;
    end
  end

  // Every line pair is back in the free list or the stage while every TX
  // tag is free, and every line in the TX share
  assert_pairs_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      pairs_settled && tx_tags_free |-> pair_count + stage_count == 16'(TX_PAIRS));

  assert_lines_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      pairs_settled && tx_tags_free |-> tx_free_lines == 16'(TX_LINES));

  // A tag returns to the pool only after its last completion or timeout
  assert_retire_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) retire_any |-> !retire_expecting);

  assert_back_retire_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) back_retire |-> !back_expecting);

  // The pair return names only a TX tag whose read has ended and been
  // released or orphaned, and which has not retired yet
  assert_back_tag_tx :
  assert property (@(posedge clk) disable iff (!rst_n) back_valid |-> back_tx);

  assert_back_tag_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_valid |-> back_allocated && !back_expecting && (back_released || back_orphan));

  // Each read reports once, and only when no completion is still expected.
  // A timeout ends the expectation in the cycle it reports.
  assert_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) finish_now |-> !finish_done_sent);

  assert_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_now && !sweep_take |-> !finish_expecting);

  // A read that never left ends withdrawn, and only such a read does. Every
  // timeout comes from the sweep.
  assert_withdrawn_unsent :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_now && !pf_reset |-> (finish_status == RD_WITHDRAWN) == !finish_sent);

  assert_timeout_from_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_now && !pf_reset |-> (finish_status == RD_TIMEOUT) == sweep_take);

  // Sent and drop notices. Egress never sends and drops one read, and a
  // dropped read raises no error. The sweep takes a timeout only on a read
  // that has left, and never on one whose notice was taken in the cycle its
  // stamp was read or in the cycle it was sampled.
  logic [TAG_SPAN-1:0] sent_take_view;
  logic [TAG_SPAN-1:0] sent_take_q;
  logic [TAG_SPAN-1:0] sent_take_q2;

  assign sent_take_view = TAG_SPAN'(sent_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_take_q  <= '0;
      sent_take_q2 <= '0;
    end else begin
      sent_take_q  <= sent_take_view;
      sent_take_q2 <= sent_take_q;
    end
  end

  assert_notice_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_sent_valid && notice_drop_valid |-> notice_sent_tag != notice_drop_tag);
  assert_notice_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) (sent_take & drop_take) == '0);
  assert_timeout_after_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_take |-> sweep_sent && !sent_take_view[sweep_tag]
      && !sent_take_q[sweep_tag] && !sent_take_q2[sweep_tag]);

  // Every notice names a granted tag whose read has not left yet, and none
  // comes under a PF reset. Notices are checked against the tag state in the
  // cycle the tracker takes them.
  logic                   notice_sent_q;
  logic [      TAG_W-1:0] notice_sent_tag_q;
  logic                   notice_drop_q;
  logic [      TAG_W-1:0] notice_drop_tag_q;
  logic [$clog2(TAGS)-1:0] sent_index;
  logic [$clog2(TAGS)-1:0] drop_index;

  assign sent_index = notice_sent_tag_q[$clog2(TAGS)-1:0];
  assign drop_index = notice_drop_tag_q[$clog2(TAGS)-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_sent_q <= 1'b0;
      notice_drop_q <= 1'b0;
    end else begin
      notice_sent_q <= notice_sent_valid;
      notice_drop_q <= notice_drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    notice_sent_tag_q <= notice_sent_tag;
    notice_drop_tag_q <= notice_drop_tag;
  end

  assert_notice_outside_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_sent_valid || notice_drop_valid |-> !pf_reset);

  assert_sent_notice_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_sent_q && !pf_reset |-> int'(notice_sent_tag_q) < TAGS
      && tag_state[sent_index].allocated && !tag_state[sent_index].sent);

  assert_drop_notice_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_drop_q && !pf_reset |-> int'(notice_drop_tag_q) < TAGS
      && tag_state[drop_index].allocated && !tag_state[drop_index].sent);

  // Error events to AER. Every completion error and timeout raised is sent a
  // cycle later, held on its tag until sent, or dropped with the held
  // reports by a PF reset. A timeout that meets a completion error in the
  // reset cycle is dropped with them.
  logic [31:0] errors_raised_q;
  logic [31:0] errors_sent_q;
  logic [31:0] errors_dropped_q;
  logic [31:0] errors_held;

  assign errors_held = 32'($countones(report_held));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errors_raised_q  <= '0;
      errors_sent_q    <= '0;
      errors_dropped_q <= '0;
    end else begin
      errors_raised_q <= errors_raised_q + 32'(cpl_error) + 32'(sweep_take);
      errors_sent_q   <= errors_sent_q + 32'(err_valid);
      if (pf_reset) begin
        errors_dropped_q <= errors_dropped_q + errors_held + 32'(sweep_take && cpl_error);
      end
    end
  end

  // One completion starts a cycle, so it is unexpected, malformed, poisoned
  // or an abort at most, and the report slot counts one completion error
  assert_one_cpl_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cpl_outcome));

  assert_error_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      errors_raised_q == errors_sent_q + 32'(err_valid) + errors_held + errors_dropped_q);

  // A held timeout report keeps its tag allocated, with its read ended
  for (genvar t = 0; t < TAGS; t++) begin : g_held
    assert_held_report_ended :
    assert property (@(posedge clk) disable iff (!rst_n)
        report_held[t] && !pf_reset |-> tag_state[t].allocated && !tag_state[t].expecting);
  end

  assert_held_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) pf_reset |=> report_held == '0);

  // A held timeout report waits only while the error output is taken. The
  // output is left idle with a report held for one cycle at most, the cycle
  // in which the next held report is picked.
  logic held_idle;

  assign held_idle = report_held != '0 && !pf_reset && !error_event;

  assert_held_report_served :
  assert property (@(posedge clk) disable iff (!rst_n) held_idle |=> !held_idle);

  // A deferred finish likewise waits only while the finish slot is taken
  logic deferred_idle;

  assign deferred_idle = deferred_any && !pf_reset && !finish_now;

  assert_deferred_finish_served :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_idle |=> !deferred_idle);

  assert_held_report_kept :
  assert property (@(posedge clk) disable iff (!rst_n) retire_any |-> !retire_held);

  assert_back_held_report_kept :
  assert property (@(posedge clk) disable iff (!rst_n) back_retire |-> !back_held);

  // Outstanding reads of a function never wrap, so a function reset that
  // waits for none cannot hang
  assert_outstanding_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_now && !pf_reset && (int'(finish_func) < FUNCS) |->
      outstanding_view[finish_func] != '0);

  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    assert_outstanding_bound :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[f] <= COUNT_W'(TAGS));
  end

  // The TX share is never overcommitted, and a TX read is granted only
  // with its lines free and its pairs in the stage
  assert_tx_budget :
  assert property (@(posedge clk) disable iff (!rst_n) tx_free_lines <= 16'(TX_LINES));

  assert_tx_grant_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[CPL_CLIENT_DMA_TX] && alloc_ready[CPL_CLIENT_DMA_TX]
      |-> 16'(alloc[CPL_CLIENT_DMA_TX].lines) <= tx_free_lines
      && (16'(alloc[CPL_CLIENT_DMA_TX].lines) + 16'd1) / 16'd2 <= stage_count);

  for (genvar c = 0; c < NUM_CPL_CLIENTS; c++) begin : g_client
    // The waiting request is held in flops and compared with |-> instead of
    // |=> and $stable, because Verilator 5.052 samples a variable declared in
    // a generate loop from the first iteration only.
    tag_alloc_req_t client_request;
    logic           waiting_q;
    tag_alloc_req_t waiting_request_q;

    assign client_request = alloc[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q         <= 1'b0;
        waiting_request_q <= '0;
      end else begin
        waiting_q         <= alloc_valid[c] && !alloc_ready[c];
        waiting_request_q <= client_request;
      end
    end

    assert_alloc_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> alloc_valid[c] && client_request == waiting_request_q);

    assert_alloc_lines :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[c] |-> alloc[c].lines != '0
        && alloc[c].lines <= READ_LINES_W'(READ_LINES_MAX));
  end

  // Descriptor and walk tags are granted from the free pool
  assert_desc_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ready[CPL_CLIENT_QMGR] |-> free_view[alloc_tag[CPL_CLIENT_QMGR][TAG_INDEX_W-1:0]]);

  assert_walk_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ready[CPL_CLIENT_XLATE] |-> free_view[alloc_tag[CPL_CLIENT_XLATE][TAG_INDEX_W-1:0]]);

  assert_desc_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[CPL_CLIENT_QMGR] |-> alloc[CPL_CLIENT_QMGR].lines <= READ_LINES_W'(2));

endmodule

bind hep_cpl_tracker hep_cpl_tracker_checker #(
  .TAGS    (TAGS),
  .TX_LINES(TX_LINES),
  .TX_PAIRS(TX_PAIRS),
  .FUNCS   (FUNCS),
  .COUNT_W (COUNT_W)
) u_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .tag_free_q      (tag_free_q),
  .alloc_valid     (client_cpl_alloc_valid),
  .alloc           (client_cpl_alloc),
  .alloc_ready     (cpl_client_alloc_ready),
  .alloc_tag       (cpl_client_alloc_tag),
  .pf_reset        (pf_reset),
  .finish_now      (finish_now),
  .finish_func     (finish_func),
  .outstanding     (outstanding_q),
  .finish_done_sent(tag_q[finish_index].done_sent),
  .finish_expecting(tag_q[finish_index].expecting),
  .finish_status   (finish_status),
  .finish_sent     (tag_q[finish_index].sent),
  .sweep_take      (sweep_take),
  .sweep_tag       (TAG_INDEX_W'(sweep_tag_q)),
  .sweep_sent      (tag_q[sweep_tag_q].sent),
  .sent_take       (sent_take),
  .drop_take       (drop_take),
  .notice_sent_valid(tlptx_cpl_sent_valid),
  .notice_sent_tag (tlptx_cpl_sent_tag),
  .notice_drop_valid(tlptx_cpl_drop_valid),
  .notice_drop_tag (tlptx_cpl_drop_tag),
  .cpl_error       (cpl_error),
  .cpl_outcome     ({cpl_unexpected, cpl_malformed, cpl_poisoned, cpl_abort}),
  .err_valid       (cpl_cfg_err_valid),
  .report_held     (report_held_q),
  .tag_state       (tag_q),
  .error_event     (cpl_error || sweep_take || held_report),
  .deferred_any    (deferred_tags != '0),
  .retire_any      (retire_any),
  .retire_expecting(tag_q[retire_tag].expecting),
  .retire_held     (report_held_q[retire_tag]),
  .back_retire     (back_retire),
  .back_valid      (back_valid_q),
  .back_tx         (back_tag_q < INDEX_W'(TX_TAGS)),
  .back_allocated  (tag_q[back_tag_q].allocated),
  .back_released   (tag_q[back_tag_q].released),
  .back_orphan     (tag_q[back_tag_q].orphan),
  .back_expecting  (tag_q[back_tag_q].expecting),
  .back_held       (report_held_q[back_tag_q]),
  .tx_free_lines   (16'(tx_free_lines)),
  .tx_tags_free    (&tag_free_q[TX_TAGS-1:0]),
  .pairs_settled   (u_alloc.init_done_q && tx_pairs_held == '0),
  .pair_count      (16'(u_alloc.pair_count)),
  .stage_count     (16'(u_alloc.stage_count_q))
);
