// =============================================================================
// hep_cpl_tracker_formal.sv : formal harness of hep_cpl_tracker
// =============================================================================

module hep_cpl_tracker_formal
  import hep_pkg::*;
#(
  parameter int       TX_TAGS   = 2,
  parameter int       DESC_TAGS = 2,
  parameter int       WALK_TAGS = 2,
  parameter int       TX_LINES  = 4,
  parameter int       TX_PAIRS  = 3,
  parameter int       FUNCS     = 2,
  parameter int       TIMER_W   = 2,
  parameter int       MAX_LINES = READ_LINES_MAX,
  parameter bit [5:0] CHECK     = 6'b111111,
  parameter bit [5:0] ASSUME    = 6'b000000
) (
  input logic                       clk,
  input logic                       alloc_valid  [NUM_CPL_CLIENTS],
  input tag_alloc_req_t             alloc_req    [NUM_CPL_CLIENTS],
  input logic                       release_valid[NUM_CPL_CLIENTS],
  input logic           [TAG_W-1:0] release_tag  [NUM_CPL_CLIENTS],
  input logic                       cpl_valid,
  input logic                       sent_valid,
  input logic           [TAG_W-1:0] sent_tag,
  input logic                       drop_valid,
  input logic           [TAG_W-1:0] drop_tag,
  input cpl_hdr_t                   cpl_hdr,
  input logic           [      1:0] quiesce,
  input logic                       reg_valid,
  input reg_req_t                   reg_req
);

  localparam int TAGS = TX_TAGS + DESC_TAGS + WALK_TAGS;

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // Uninitialized and never written, so it holds one arbitrary tag
  logic [TAG_W-1:0] watch_tag;

  always_ff @(posedge clk) watch_tag <= watch_tag;

  always @(posedge clk) begin
    assume (watch_tag < TAG_W'(TAGS));
  end

  // ===========================================================================
  // Unit under test at reduced sizes
  // ===========================================================================

  func_ctrl_t               func_ctrl;
  logic        [  TAGS-1:0] egress_q;
  tlp_beat_t                beat;
  logic                     alloc_ready  [NUM_CPL_CLIENTS];
  logic        [ TAG_W-1:0] alloc_tag    [NUM_CPL_CLIENTS];
  logic                     done_valid   [NUM_CPL_CLIENTS];
  read_done_t               done         [NUM_CPL_CLIENTS];
  logic                     rd_valid     [NUM_CPL_CLIENTS];
  cpl_rd_req_t              rd_req       [NUM_CPL_CLIENTS];
  logic                     rd_data_valid[NUM_CPL_CLIENTS];
  logic        [DATA_W-1:0] rd_data      [NUM_CPL_CLIENTS];

  always_comb begin
    func_ctrl             = '0;
    func_ctrl.quiesce_req = NUM_FUNC'(quiesce);
    beat                  = '0;
    beat.sop              = 1'b1;
    beat.eop              = 1'b1;
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      rd_valid[c] = 1'b0;
      rd_req[c]   = '0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hep_cpl_tracker #(
    .TX_TAGS  (TX_TAGS),
    .DESC_TAGS(DESC_TAGS),
    .WALK_TAGS(WALK_TAGS),
    .TX_LINES (TX_LINES),
    .TX_PAIRS (TX_PAIRS),
    .FUNCS    (FUNCS),
    .TIMER_W  (TIMER_W)
  ) dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tlprx_cpl_valid         (cpl_valid),
    .tlprx_cpl_beat          (beat),
    .tlprx_cpl_hdr           (cpl_hdr),
    .tlptx_cpl_sent_valid    (sent_valid),
    .tlptx_cpl_sent_tag      (sent_tag),
    .tlptx_cpl_drop_valid    (drop_valid),
    .tlptx_cpl_drop_tag      (drop_tag),
    .cpl_cfg_err_valid       (),
    .cpl_cfg_err             (),
    .cpl_cfg_abort_valid     (),
    .cpl_cfg_abort_target    (),
    .cpl_cfg_abort_func      (),
    .cpl_cfg_outstanding     (),
    .cfg_func_ctrl           (func_ctrl),
    .cpl_cfg_quiesce_ack     (),
    .cpl_cfg_reset_ack       (),
    .client_cpl_alloc_valid  (alloc_valid),
    .client_cpl_alloc        (alloc_req),
    .cpl_client_alloc_ready  (alloc_ready),
    .cpl_client_alloc_tag    (alloc_tag),
    .cpl_client_done_valid   (done_valid),
    .cpl_client_done         (done),
    .client_cpl_rd_valid     (rd_valid),
    .client_cpl_rd           (rd_req),
    .cpl_client_rd_data_valid(rd_data_valid),
    .cpl_client_rd_data      (rd_data),
    .client_cpl_release_valid(release_valid),
    .client_cpl_release_tag  (release_tag),
    .mmio_reg_req            (reg_req),
    .mmio_reg_req_valid      (reg_valid),
    .reg_mmio_rsp_valid      (),
    .reg_mmio_rsp            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hep_cpl_tracker_props #(
    .TAGS   (TAGS),
    .TX_TAGS(TX_TAGS),
    .TIMER_W(TIMER_W),
    .CHECK  (CHECK),
    .ASSUME (ASSUME)
  ) u_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .pf_reset          (func_ctrl.reset_req[PF_FUNC]),
    .alloc_grant       (dut.alloc_grant),
    .alloc_tag         (alloc_tag),
    .done_valid        (done_valid),
    .done              (done),
    .finish_now        (dut.finish_now),
    .finish_tag        (dut.finish_tag),
    .finish_status     (dut.finish_status),
    .finish_orphan     (dut.finish_orphan),
    .retire_any        (dut.retire_any),
    .retire_tag        (TAG_W'(dut.retire_tag)),
    .back_retire       (dut.back_retire),
    .back_tag          (TAG_W'(dut.back_tag_q)),
    .back_valid        (dut.back_valid_q),
    .back_allocated    (dut.tag_q[dut.back_tag_q].allocated),
    .back_expecting    (dut.tag_q[dut.back_tag_q].expecting),
    .back_released     (dut.tag_q[dut.back_tag_q].released),
    .back_orphan       (dut.tag_q[dut.back_tag_q].orphan),
    .watch_allocated   (dut.tag_q[watch_tag].allocated),
    .watch_expecting   (dut.tag_q[watch_tag].expecting),
    .watch_report_held (dut.report_held_q[watch_tag]),
    .sent_notice       (sent_valid && sent_tag == watch_tag && egress_q[watch_tag]),
    .drop_notice       (drop_valid && drop_tag == watch_tag && egress_q[watch_tag]),
    .cpl_sop           (dut.sop),
    .cpl_tag           (dut.hdr_tag),
    .cpl_accept        (dut.cpl_accept),
    .cpl_unexpected    (dut.cpl_unexpected),
    .tag_free          (dut.tag_free_q),
    .quarantine        (dut.quarantine_q),
    .timeout           (dut.timeout_q),
    .watch_tag_i       (watch_tag)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================
  // A granted read waits at egress from the cycle after its grant until its
  // sent or drop notice, and gets exactly one of them. Egress gives a notice
  // only for a read that waits there, never both notices for one read, and
  // none in a PF reset.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if ((sent_valid && sent_tag == TAG_W'(t)) || (drop_valid && drop_tag == TAG_W'(t))) begin
          egress_q[t] <= 1'b0;
        end
        for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
          if (dut.alloc_grant[c] && alloc_tag[c] == TAG_W'(t)) begin
            egress_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    assume (!sent_valid || (sent_tag < TAG_W'(TAGS) && egress_q[sent_tag]));
    assume (!drop_valid || (drop_tag < TAG_W'(TAGS) && egress_q[drop_tag]));
    assume (!(sent_valid && drop_valid && sent_tag == drop_tag));
    assume (!dut.pf_reset || !(sent_valid || drop_valid));
  end

  // ===========================================================================
  // Facts of the notices
  // ===========================================================================
  // These hold in the design and are asserted in the quarantine and done
  // proofs, so that pdr need not find them. The other proofs leave them out
  // because they slow the retirement proof past its limit. A notice reaches
  // the tag state through the decode flops, so a read is between its notice
  // and its sent bit for one cycle.

  logic [TAGS-1:0] pending;

  always_comb begin
    pending = '0;
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      if (dut.alloc_pending_q[c]) pending |= dut.alloc_target_q[c];
    end
  end

  always @(posedge clk) begin
    if (rst_n && (CHECK[1] || CHECK[5])) begin
      // Read at egress and its notice
      assert (!egress_q[watch_tag] || (!dut.tag_free_q[watch_tag] && !dut.quarantine_q[watch_tag]
                               && !dut.sent_select_q[watch_tag] && !dut.drop_select_q[watch_tag]));
      assert (!egress_q[watch_tag] || !dut.tag_q[watch_tag].allocated
              || (dut.tag_q[watch_tag].expecting && !dut.tag_q[watch_tag].sent && !dut.tag_q[watch_tag].finishing));
      assert (!(dut.sent_select_q[watch_tag] || dut.drop_select_q[watch_tag])
              || (dut.tag_q[watch_tag].allocated && dut.tag_q[watch_tag].expecting && !dut.tag_q[watch_tag].sent));
      assert (!(dut.sent_select_q[watch_tag] && dut.drop_select_q[watch_tag]));
      assert (!egress_q[watch_tag] || dut.tag_q[watch_tag].allocated || pending[watch_tag]);
      assert (!pending[watch_tag] || (egress_q[watch_tag] && !dut.tag_free_q[watch_tag] && !dut.quarantine_q[watch_tag]));
      assert (!(dut.tag_q[watch_tag].allocated && dut.tag_q[watch_tag].expecting && !dut.tag_q[watch_tag].sent)
              || egress_q[watch_tag] || dut.sent_select_q[watch_tag] || dut.drop_select_q[watch_tag]);
      assert (!dut.tag_q[watch_tag].allocated || !dut.tag_q[watch_tag].expecting
              || (!dut.tag_q[watch_tag].finishing && !dut.tag_q[watch_tag].deferred
                  && dut.tag_q[watch_tag].status != RD_TIMEOUT
                  && dut.tag_q[watch_tag].status != RD_WITHDRAWN));

      // Only the sweep ends a read with a timeout, and only a drop withdraws one
      assert (!dut.finish_hold_q || !(dut.finish_hold_status_q inside {RD_TIMEOUT, RD_WITHDRAWN}));
      assert (!(dut.u_intake.pending_status_q inside {RD_TIMEOUT, RD_WITHDRAWN}));
      for (int d = 0; d < dut.u_intake.DONE_DELAY; d++) begin
        assert (!dut.u_intake.delay_valid_q[d]
                || !(dut.u_intake.delay_status_q[d] inside {RD_TIMEOUT, RD_WITHDRAWN}));
      end

      // Watched tag against the record of its notices
      assert (u_props.held_q == (dut.tag_q[watch_tag].allocated || pending[watch_tag]));
      assert (!(dut.tag_q[watch_tag].allocated && pending[watch_tag]));
      assert (dut.tag_q[watch_tag].allocated
              || (!dut.tag_q[watch_tag].finishing && !dut.tag_q[watch_tag].deferred));
      assert (!dut.tag_q[watch_tag].deferred || dut.tag_q[watch_tag].finishing);
      // Finish in flight
      assert (!(dut.finish_hold_q && dut.finish_hold_tag_q == watch_tag)
              || (dut.tag_q[watch_tag].allocated && dut.tag_q[watch_tag].finishing
                  && !u_props.dropped_q));
      for (int d = 0; d < dut.u_intake.DONE_DELAY; d++) begin
        assert (!(dut.u_intake.delay_valid_q[d] && dut.u_intake.delay_tag_q[d] == watch_tag)
                || (dut.tag_q[watch_tag].allocated && dut.tag_q[watch_tag].finishing
                    && !dut.tag_q[watch_tag].expecting && !u_props.dropped_q));
      end
      assert (!egress_q[watch_tag] || (!u_props.sent_q && !u_props.dropped_q));
      assert (!dut.sent_select_q[watch_tag] || (u_props.sent_q && !u_props.dropped_q));
      assert (!dut.drop_select_q[watch_tag] || (u_props.dropped_q && !u_props.sent_q));
      assert (!(dut.tag_q[watch_tag].allocated && dut.tag_q[watch_tag].sent)
              || (u_props.sent_q && !u_props.dropped_q));
      assert (!(dut.tag_q[watch_tag].allocated && !dut.tag_q[watch_tag].sent
                && !dut.tag_q[watch_tag].expecting) || u_props.dropped_q);
      assert (!(dut.tag_q[watch_tag].allocated && u_props.dropped_q && !dut.drop_select_q[watch_tag])
              || (dut.tag_q[watch_tag].status == RD_WITHDRAWN && !dut.tag_q[watch_tag].sent
                  && !dut.tag_q[watch_tag].expecting));
      assert (!(dut.tag_q[watch_tag].allocated && dut.tag_q[watch_tag].status == RD_WITHDRAWN)
              || (u_props.dropped_q && !dut.tag_q[watch_tag].sent
                  && !dut.tag_q[watch_tag].expecting));
      assert (!(dut.tag_q[watch_tag].allocated && dut.tag_q[watch_tag].status == RD_TIMEOUT)
              || (u_props.sent_q && !u_props.dropped_q && u_props.timed_out_q
                  && !dut.tag_q[watch_tag].finishing && !dut.tag_q[watch_tag].deferred));
      assert (!u_props.sent_q || u_props.sent_age_q != '0);
      assert (!u_props.timed_out_q || u_props.quarantine_age_q != '0);
    end
  end

  // ===========================================================================
  // Clients
  // ===========================================================================
  // Each client holds its request until granted, asks for a line count it
  // may use, of function 0 or 1, and releases a tag once, after its done
  // event.

  logic           [TAGS-1:0] client_done_q[NUM_CPL_CLIENTS];
  logic                      alloc_wait_q [NUM_CPL_CLIENTS];
  tag_alloc_req_t            alloc_held_q [NUM_CPL_CLIENTS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      if (!rst_n) begin
        client_done_q[c] <= '0;
        alloc_wait_q[c]  <= 1'b0;
      end else begin
        alloc_wait_q[c] <= alloc_valid[c] && !alloc_ready[c];
        alloc_held_q[c] <= alloc_req[c];
        if (done_valid[c] && done[c].tag < TAG_W'(TAGS)) begin
          client_done_q[c][done[c].tag] <= 1'b1;
        end
        if (release_valid[c] && release_tag[c] < TAG_W'(TAGS)) begin
          client_done_q[c][release_tag[c]] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      assume (!alloc_wait_q[c] || (alloc_valid[c] && alloc_req[c] == alloc_held_q[c]));
      assume (!alloc_valid[c] || (alloc_req[c].func < FUNC_W'(FUNCS) && alloc_req[c].lines != '0));
      assume (!release_valid[c]
              || (release_tag[c] < TAG_W'(TAGS) && client_done_q[c][release_tag[c]]));
    end
    assume (!alloc_valid[CPL_CLIENT_XLATE] || alloc_req[CPL_CLIENT_XLATE].lines == READ_LINES_W'(1));
    assume (!alloc_valid[CPL_CLIENT_QMGR] || alloc_req[CPL_CLIENT_QMGR].lines <= READ_LINES_W'(2));
    assume (!alloc_valid[CPL_CLIENT_QMGR] || alloc_req[CPL_CLIENT_QMGR].lines <= READ_LINES_W'(MAX_LINES));
    assume (!alloc_valid[CPL_CLIENT_DMA_TX]
            || alloc_req[CPL_CLIENT_DMA_TX].lines <= READ_LINES_W'(MAX_LINES));
  end

endmodule
