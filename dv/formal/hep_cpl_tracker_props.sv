// =============================================================================
// hep_cpl_tracker_props.sv : tag ownership, quarantine and done events
// =============================================================================

module hep_cpl_tracker_props
  import hep_pkg::*;
#(
  parameter int       TAGS    = NUM_TAGS,
  parameter int       TX_TAGS = CPL_TX_TAGS,
  parameter int       TIMER_W = 32,
  parameter bit [5:0] CHECK   = 6'b111111,
  parameter bit [5:0] ASSUME  = 6'b000000
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       pf_reset,
  input logic                       alloc_grant   [NUM_CPL_CLIENTS],
  input logic         [  TAG_W-1:0] alloc_tag     [NUM_CPL_CLIENTS],
  input logic                       done_valid    [NUM_CPL_CLIENTS],
  input read_done_t                 done          [NUM_CPL_CLIENTS],
  input logic                       finish_now,
  input logic         [  TAG_W-1:0] finish_tag,
  input read_status_e               finish_status,
  input logic                       finish_orphan,
  input logic                       retire_any,
  input logic         [  TAG_W-1:0] retire_tag,
  input logic                       back_retire,
  input logic         [  TAG_W-1:0] back_tag,
  input logic                       back_valid,
  input logic                       back_allocated,
  input logic                       back_expecting,
  input logic                       back_released,
  input logic                       back_orphan,
  input logic                       watch_allocated,
  input logic                       watch_expecting,
  input logic                       watch_report_held,
  input logic                       sent_notice,
  input logic                       drop_notice,
  input logic                       cpl_sop,
  input logic         [  TAG_W-1:0] cpl_tag,
  input logic                       cpl_accept,
  input logic                       cpl_unexpected,
  input logic         [   TAGS-1:0] tag_free,
  input logic         [   TAGS-1:0] quarantine,
  input logic         [TIMER_W-1:0] timeout,
  input logic         [  TAG_W-1:0] watch_tag_i
);

  localparam int AGE_W = TIMER_W + 1;

  // ===========================================================================
  // Life of the watched tag
  // ===========================================================================

  logic [NUM_CPL_CLIENTS-1:0] grant;
  logic [NUM_CPL_CLIENTS-1:0] done_event;
  logic                       retire;
  logic                       retire_scan;
  logic                       retire_back;
  logic                       finish;
  logic                       timeout_event;
  logic                       watch_free;
  logic                       watch_quarantine;
  logic                       dropped_q;

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      grant[c]      = alloc_grant[c] && alloc_tag[c] == watch_tag_i;
      done_event[c] = done_valid[c] && done[c].tag == watch_tag_i;
    end
  end

  assign retire_scan      = retire_any && retire_tag == watch_tag_i;
  assign retire_back      = back_retire && back_tag == watch_tag_i;
  assign retire           = retire_scan || retire_back;
  assign finish           = finish_now && finish_tag == watch_tag_i;
  assign timeout_event    = finish && finish_status == RD_TIMEOUT;
  assign watch_free       = tag_free[watch_tag_i];
  assign watch_quarantine = quarantine[watch_tag_i];

  logic                       held_q;
  logic                       sent_q;
  logic                       sent_taken_q;
  logic                       finished_q;
  logic                       done_q;
  logic                       report_q;
  logic                       timed_out_q;
  logic [          AGE_W-1:0] quarantine_age_q;
  logic [        TIMER_W-1:0] least_timeout_q;
  logic [NUM_CPL_CLIENTS-1:0] owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      sent_q       <= 1'b0;
      sent_taken_q <= 1'b0;
      dropped_q    <= 1'b0;
      finished_q   <= 1'b0;
      done_q       <= 1'b0;
      report_q     <= 1'b0;
      owner_q      <= '0;
    end else if (pf_reset) begin
      held_q       <= 1'b0;
      sent_q       <= 1'b0;
      sent_taken_q <= 1'b0;
      dropped_q    <= 1'b0;
      finished_q   <= 1'b0;
      done_q       <= 1'b0;
      report_q     <= 1'b0;
      owner_q      <= '0;
    end else begin
      report_q     <= finish && !finish_orphan;
      sent_taken_q <= sent_q && grant == '0;
      if (grant != '0) begin
        held_q     <= 1'b1;
        sent_q     <= 1'b0;
        dropped_q  <= 1'b0;
        finished_q <= 1'b0;
        done_q     <= 1'b0;
        owner_q    <= grant;
      end else begin
        if (retire) held_q <= 1'b0;
        if (sent_notice) sent_q <= 1'b1;
        if (drop_notice) dropped_q <= 1'b1;
        if (finish) finished_q <= 1'b1;
        if (done_event != '0) done_q <= 1'b1;
      end
    end
  end

  // Cycles since the sent notice of the watched tag's read, and the least
  // CPL_TIMEOUT seen since then
  logic [  AGE_W-1:0] sent_age_q;
  logic [TIMER_W-1:0] sent_least_timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_age_q           <= '0;
      sent_least_timeout_q <= '0;
    end else if (sent_notice) begin
      sent_age_q           <= AGE_W'(1);
      sent_least_timeout_q <= timeout;
    end else begin
      if (sent_age_q != '1) sent_age_q <= sent_age_q + 1'b1;
      if (timeout < sent_least_timeout_q) sent_least_timeout_q <= timeout;
    end
  end

  // Cycles since the last timeout of the watched tag, and the least
  // CPL_TIMEOUT seen since then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_out_q      <= 1'b0;
      quarantine_age_q <= '0;
      least_timeout_q  <= '0;
    end else if (timeout_event) begin
      timed_out_q      <= 1'b1;
      quarantine_age_q <= AGE_W'(1);
      least_timeout_q  <= timeout;
    end else if (grant != '0) begin
      timed_out_q <= 1'b0;
    end else begin
      if (quarantine_age_q != '1) quarantine_age_q <= quarantine_age_q + 1'b1;
      if (timeout < least_timeout_q) least_timeout_q <= timeout;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Each group is asserted when its CHECK bit is set, otherwise assumed when
  // its ASSUME bit is set. The proofs take the groups in the order below and
  // assume only groups proved before, so that no reasoning is circular.
  localparam int OWN = 0;
  localparam int QUARANTINE = 1;
  localparam int ACCEPT = 2;
  localparam int RETIRE = 3;
  localparam int DONE_ONCE = 4;
  localparam int DONE_SENT = 5;

  logic ok_grant_free;
  logic ok_grant_pool;
  logic ok_grant_single;
  logic ok_pool_exact;
  logic ok_quarantine_after_timeout;
  logic ok_reuse_after_quarantine;
  logic ok_timeout_after_sent;
  logic ok_drop_status;
  logic ok_accept_owner;
  logic ok_stray_unexpected;
  logic ok_retire_after_end;
  logic ok_done_once;
  logic ok_done_reported;
  logic ok_back_tx;
  logic ok_back_owned;
  logic ok_held_ended;

  // Exclusive ownership
  assign ok_grant_free = !rst_n || grant == '0 || !held_q;
  assign ok_grant_pool = !rst_n || pf_reset || grant == '0 || watch_free;
  assign ok_grant_single = !rst_n || (grant & (grant - 1'b1)) == '0;

  // The pool holds the tag exactly when no read or quarantine has it
  assign ok_pool_exact = !rst_n || pf_reset || watch_free == !(held_q || watch_quarantine);

  // No reuse before one CPL_TIMEOUT after a timeout
  assign ok_quarantine_after_timeout = !rst_n || !watch_quarantine || timed_out_q;
  assign ok_reuse_after_quarantine   = !rst_n || grant == '0 || !timed_out_q
    || quarantine_age_q >= AGE_W'(least_timeout_q);

  // A timeout only on a read that has left, CPL_TIMEOUT or more after its
  // sent notice
  assign ok_timeout_after_sent = !rst_n || !timeout_event
    || (sent_q && sent_age_q >= AGE_W'(sent_least_timeout_q));

  // Data is taken only by the read that holds the tag, after its sent
  // notice and before it finishes, and any other completion for the tag is
  // logged as unexpected. A completion is matched when it arrives at least
  // a cycle after the notice, so it starts two cycles after it.
  assign ok_accept_owner = !rst_n || !(cpl_accept && cpl_tag == watch_tag_i)
    || (held_q && sent_taken_q && !finished_q);
  assign ok_stray_unexpected = !rst_n || !(cpl_sop && cpl_tag == watch_tag_i)
    || (held_q && sent_taken_q && !finished_q) || cpl_unexpected;

  // Retirement after the last completion or the timeout
  assign ok_retire_after_end = !rst_n || !retire || (held_q && finished_q);

  // One done event per allocation, to its owner, unless orphaned
  assign ok_done_once = !rst_n || done_event == '0 || (held_q && !done_q && done_event == owner_q);
  assign ok_done_reported = !rst_n || pf_reset || !report_q || done_event == owner_q;

  // A dropped read ends withdrawn, and no other read does
  assign ok_drop_status = !rst_n || !finish || (finish_status == RD_WITHDRAWN) == dropped_q;

  // Helper invariants of the pair return. It names a TX tag that still holds
  // its read, which has ended and been released or orphaned.
  assign ok_back_tx    = !rst_n || !back_valid || back_tag < TAG_W'(TX_TAGS);
  assign ok_back_owned = !rst_n || !back_valid
    || (back_allocated && !back_expecting && (back_released || back_orphan));

  // A timeout report held on the watched tag keeps it allocated after its
  // read has ended
  assign ok_held_ended = !rst_n || pf_reset || !watch_report_held
    || (watch_allocated && !watch_expecting);

  if (CHECK[OWN]) begin : g_own
    h_held_ended :
    assert property (@(posedge clk) ok_held_ended);
    h_back_tx :
    assert property (@(posedge clk) ok_back_tx);
    h_back_owned :
    assert property (@(posedge clk) ok_back_owned);
    p_grant_free :
    assert property (@(posedge clk) ok_grant_free);
    p_grant_pool :
    assert property (@(posedge clk) ok_grant_pool);
    p_grant_single :
    assert property (@(posedge clk) ok_grant_single);
    p_pool_exact :
    assert property (@(posedge clk) ok_pool_exact);
  end else if (ASSUME[OWN]) begin : g_own
    m_grant_free :
    assume property (@(posedge clk) ok_grant_free);
    m_grant_pool :
    assume property (@(posedge clk) ok_grant_pool);
    m_grant_single :
    assume property (@(posedge clk) ok_grant_single);
    m_pool_exact :
    assume property (@(posedge clk) ok_pool_exact);
  end

  if (CHECK[QUARANTINE]) begin : g_quarantine
    p_quarantine_after_timeout :
    assert property (@(posedge clk) ok_quarantine_after_timeout);
    p_reuse_after_quarantine :
    assert property (@(posedge clk) ok_reuse_after_quarantine);
    p_timeout_after_sent :
    assert property (@(posedge clk) ok_timeout_after_sent);
  end else if (ASSUME[QUARANTINE]) begin : g_quarantine
    m_quarantine_after_timeout :
    assume property (@(posedge clk) ok_quarantine_after_timeout);
    m_reuse_after_quarantine :
    assume property (@(posedge clk) ok_reuse_after_quarantine);
    m_timeout_after_sent :
    assume property (@(posedge clk) ok_timeout_after_sent);
  end

  if (CHECK[ACCEPT]) begin : g_accept
    p_accept_owner :
    assert property (@(posedge clk) ok_accept_owner);
    p_stray_unexpected :
    assert property (@(posedge clk) ok_stray_unexpected);
  end else if (ASSUME[ACCEPT]) begin : g_accept
    m_accept_owner :
    assume property (@(posedge clk) ok_accept_owner);
    m_stray_unexpected :
    assume property (@(posedge clk) ok_stray_unexpected);
  end

  if (CHECK[RETIRE]) begin : g_retire
    p_retire_after_end :
    assert property (@(posedge clk) ok_retire_after_end);
  end else if (ASSUME[RETIRE]) begin : g_retire
    m_retire_after_end :
    assume property (@(posedge clk) ok_retire_after_end);
  end

  if (CHECK[DONE_ONCE]) begin : g_done_once
    p_done_once :
    assert property (@(posedge clk) ok_done_once);
  end else if (ASSUME[DONE_ONCE]) begin : g_done_once
    m_done_once :
    assume property (@(posedge clk) ok_done_once);
  end

  if (CHECK[DONE_SENT]) begin : g_done_sent
    p_done_reported :
    assert property (@(posedge clk) ok_done_reported);
    p_drop_status :
    assert property (@(posedge clk) ok_drop_status);
  end else if (ASSUME[DONE_SENT]) begin : g_done_sent
    m_done_reported :
    assume property (@(posedge clk) ok_done_reported);
    m_drop_status :
    assume property (@(posedge clk) ok_drop_status);
  end

endmodule
