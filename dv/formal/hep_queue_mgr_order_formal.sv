// =============================================================================
// hep_queue_mgr_order_formal.sv : formal harness of hep_queue_mgr_wb
// =============================================================================

module hep_queue_mgr_order_formal
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int BOUND         = 32,
  parameter bit CHECK_REQUEST = 1'b1,
  parameter bit CHECK_COMMIT  = 1'b1,
  parameter bit CHECK_BOUND   = 1'b1,
  parameter bit CHECK_FACTS   = 1'b1,
  parameter bit CHECK_SEND    = 1'b0,
  parameter bit CHECK_XREQ    = 1'b0,
  parameter int SEND_BOUND    = 56,
  parameter int XREQ_BOUND    = 14,
  parameter int EGRESS_WAIT   = 2,
  parameter int XLATE_WAIT    = 4,
  parameter int LOAD_GAP      = 1
) (
  input logic                                     clk,
  input logic                                     clear_all,
  input logic       [               NUM_FUNC-1:0] quiesce_req,
  input logic       [               NUM_FUNC-1:0] bus_master,
  input logic                                     select_take,
  input logic                                     check_go,
  input logic                                     load_go,
  input wb_rec_t                                  load_fields,
  input logic       [DESC_BATCH*DESC_BYTES*8-1:0] wb_payload,
  input logic                                     xlate_req_ready,
  input logic                                     xlate_rsp_valid,
  input xlate_rsp_t                               xlate_rsp,
  input logic                                     unpin_take,
  input logic                                     mwr_ready,
  input logic                                     mwr_data_ready,
  input logic                                     commit_take
);

  localparam logic [2:0] REC_FREE = 3'd0;
  localparam logic [2:0] REC_RESERVED = 3'd1;
  localparam logic [2:0] REC_XREQ = 3'd2;
  localparam logic [2:0] REC_XWAIT = 3'd3;
  localparam logic [2:0] REC_READY = 3'd4;
  localparam logic [2:0] REC_SEND = 3'd5;
  localparam logic [2:0] REC_COMMIT = 3'd6;
  localparam logic [1:0] EGRESS_READ = 2'd1;
  localparam logic [1:0] EGRESS_REQ = 2'd2;
  localparam int EGRESS_W = $clog2(EGRESS_WAIT + 1);
  localparam int XLATE_W = $clog2(XLATE_WAIT + 1);
  localparam int GAP_W = $clog2(LOAD_GAP + 1);

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // Uninitialized and never written, so it holds one arbitrary record
  logic [WB_RECORD_W-1:0] watch_record;

  always_ff @(posedge clk) watch_record <= watch_record;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                          record_avail;
  logic        [WB_RECORD_W-1:0] record_id;
  logic                          take_op;
  logic                          commit_op;
  logic                          xrsp_mine;
  logic        [   XL_CTX_W-1:0] xrsp_offset;
  logic                          record_release;
  logic        [WB_RECORD_W-1:0] record_release_id;
  logic                          wb_drop_valid;
  logic        [WB_RECORD_W-1:0] wb_drop_record;
  logic                          wb_rec_valid;
  wb_rec_t                       wb_rec;
  logic                          xlate_req_valid;
  logic                          unpin_valid;
  logic                          mwr_valid;
  egress_req_t                   mwr;
  logic                          mwr_data_valid;
  logic                          commit_valid;
  commit_t                       commit;

  /* verilator lint_off PINCONNECTEMPTY */
  hep_queue_mgr_wb dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear_all        (clear_all),
    .quiesce_req      (quiesce_req),
    .bus_master       (bus_master),
    .record_avail     (record_avail),
    .record_id        (record_id),
    .record_take      (take_op),
    .record_release   (record_release),
    .record_release_id(record_release_id),
    .wb_drop_valid    (wb_drop_valid),
    .wb_drop_record   (wb_drop_record),
    .wb_rec_valid     (wb_rec_valid),
    .wb_rec           (wb_rec),
    .wb_payload       (wb_payload),
    .xlate_req_valid  (xlate_req_valid),
    .xlate_req        (),
    .xlate_req_ready  (xlate_req_ready),
    .xlate_rsp_valid  (xlate_rsp_valid),
    .xlate_rsp        (xlate_rsp),
    .unpin_valid      (unpin_valid),
    .unpin            (),
    .unpin_take       (unpin_take),
    .mwr_valid        (mwr_valid),
    .mwr              (mwr),
    .mwr_ready        (mwr_ready),
    .mwr_data_valid   (mwr_data_valid),
    .mwr_data         (),
    .mwr_data_ready   (mwr_data_ready),
    .commit_valid     (commit_valid),
    .commit           (commit),
    .commit_take      (commit_op),
    .commit_empty     (),
    .func_busy        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hep_queue_mgr_order_props #(
    .BOUND        (BOUND),
    .WATCH_ALL    (1'b0),
    .CHECK_REQUEST(CHECK_REQUEST),
    .CHECK_COMMIT (CHECK_COMMIT),
    .CHECK_BOUND  (CHECK_BOUND),
    .CHECK_SEND   (CHECK_SEND),
    .CHECK_XREQ   (CHECK_XREQ),
    .SEND_BOUND   (SEND_BOUND),
    .XREQ_BOUND   (XREQ_BOUND)
  ) u_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_all     (clear_all),
    .quiesce_req   (quiesce_req),
    .bus_master    (bus_master),
    .record_taken  (take_op),
    .record_id     (record_id),
    .load_valid    (wb_rec_valid),
    .load          (wb_rec),
    .fault_valid   (xrsp_mine && xlate_rsp.status != XL_OK),
    .fault_record  (WB_RECORD_W'(xrsp_offset)),
    .request_valid (mwr_valid),
    .request_ready (mwr_ready),
    .request_record(dut.egress_record_q),
    .request_func  (mwr.func),
    .request_bytes (mwr.byte_count),
    .commit_valid  (commit_valid),
    .commit        (commit),
    .commit_take   (commit_op),
    .xreq_request  (dut.xreq_request),
    .xreq_start    (dut.xreq_load),
    .xreq_record   (dut.xreq_pick),
    .send_request  (dut.send_request),
    .send_start    (dut.payload_read),
    .send_record   (dut.send_pick),
    .watch_record_i(watch_record)
  );

  // ===========================================================================
  // Ring stage
  // ===========================================================================
  // The select takes one operation a cycle, a commit ahead of a check. The
  // ring stage sees it two cycles later and releases the record of a commit,
  // or of a check that does not go ahead. A check that goes ahead loads its
  // record, or drops it, three cycles after that. A PF reset flushes the
  // pipeline.

  logic [            4:0] check_valid_q;
  logic [WB_RECORD_W-1:0] check_record_q [5];
  logic [            1:0] commit_valid_q;
  logic [WB_RECORD_W-1:0] commit_record_q[2];

  assign commit_op = commit_take && commit_valid && !clear_all;
  assign take_op   = select_take && record_avail && !commit_op && !clear_all;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      check_valid_q  <= '0;
      commit_valid_q <= '0;
    end else begin
      check_valid_q <= {
        check_valid_q[3:2], check_valid_q[1] && check_go, check_valid_q[0], take_op
      };
      commit_valid_q <= {commit_valid_q[0], commit_op};
    end
  end

  always_ff @(posedge clk) begin
    check_record_q[0]  <= record_id;
    commit_record_q[0] <= commit.record;
    for (int s = 1; s < 5; s++) check_record_q[s] <= check_record_q[s-1];
    commit_record_q[1] <= commit_record_q[0];
  end

  assign record_release    = commit_valid_q[1] || (check_valid_q[1] && !check_go);
  assign record_release_id = commit_valid_q[1] ? commit_record_q[1] : check_record_q[1];
  assign wb_rec_valid      = check_valid_q[4] && load_go;
  assign wb_drop_valid     = check_valid_q[4] && !load_go;
  assign wb_drop_record    = check_record_q[4];

  always_comb begin
    wb_rec        = load_fields;
    wb_rec.record = check_record_q[4];
  end

  // ===========================================================================
  // Translation and egress
  // ===========================================================================
  // A writeback context is answered once, while its record waits for the
  // answer, and within XLATE_WAIT cycles of the request. Egress takes a
  // request or a data beat, and the translation port a request, within
  // EGRESS_WAIT cycles.

  logic [ XLATE_W-1:0] xlate_wait_q   [WB_RECORDS];
  logic [EGRESS_W-1:0] request_wait_q;
  logic [EGRESS_W-1:0] data_wait_q;
  logic [EGRESS_W-1:0] xreq_wait_q;

  assign xrsp_offset = xlate_rsp.ctx - XL_CTX_W'(WB_CTX_BASE);
  assign xrsp_mine   = xlate_rsp_valid && xlate_rsp.ctx >= XL_CTX_W'(WB_CTX_BASE)
                    && xlate_rsp.ctx < XL_CTX_W'(WB_CTX_BASE + WB_RECORDS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_wait_q <= '0;
      data_wait_q    <= '0;
      xreq_wait_q    <= '0;
      for (int k = 0; k < WB_RECORDS; k++) xlate_wait_q[k] <= '0;
    end else begin
      request_wait_q <= (mwr_valid && !mwr_ready) ? request_wait_q + 1'b1 : '0;
      data_wait_q    <= (mwr_data_valid && !mwr_data_ready) ? data_wait_q + 1'b1 : '0;
      xreq_wait_q    <= (xlate_req_valid && !xlate_req_ready) ? xreq_wait_q + 1'b1 : '0;
      for (int k = 0; k < WB_RECORDS; k++) begin
        if (dut.state_q[k] == REC_XWAIT && !dut.fault_q[k]
            && !(xrsp_mine && xrsp_offset == XL_CTX_W'(k))) begin
          xlate_wait_q[k] <= xlate_wait_q[k] + 1'b1;
        end else begin
          xlate_wait_q[k] <= '0;
        end
      end
    end
  end

  always @(posedge clk) begin
    assume (!xrsp_mine || (dut.state_q[WB_RECORD_W'(xrsp_offset)] == REC_XWAIT
                           && !dut.fault_q[WB_RECORD_W'(xrsp_offset)]));
  end

  // Waits and the load rate matter to the bound only
  logic [GAP_W-1:0] gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) gap_q <= '0;
    else gap_q <= wb_rec_valid ? GAP_W'(LOAD_GAP - 1) : (gap_q != '0 ? gap_q - 1'b1 : '0);
  end

  if (CHECK_BOUND || CHECK_SEND || CHECK_XREQ) begin : g_waits
    always @(posedge clk) begin
      assume (!wb_rec_valid || gap_q == '0);
      assume (!mwr_valid || mwr_ready || request_wait_q < EGRESS_W'(EGRESS_WAIT));
      assume (!mwr_data_valid || mwr_data_ready || data_wait_q < EGRESS_W'(EGRESS_WAIT));
      assume (!xlate_req_valid || xlate_req_ready || xreq_wait_q < EGRESS_W'(EGRESS_WAIT));
      for (int k = 0; k < WB_RECORDS; k++) begin
        assume (!(dut.state_q[k] == REC_XWAIT && !dut.fault_q[k])
                || (xrsp_mine && xrsp_offset == XL_CTX_W'(k))
                || xlate_wait_q[k] < XLATE_W'(XLATE_WAIT));
      end
    end
  end

  // ===========================================================================
  // Record facts
  // ===========================================================================
  // These facts tie the watched record's state to the properties' own record
  // of it. They are proved with the properties and make them inductive.

  logic    [          2:0] watch_state;
  logic                    watch_loaded;
  logic                    watch_accepted;
  logic    [   RING_W-1:0] watch_ring;
  logic    [          3:0] watch_count;
  logic                    watch_busy;
  logic    [WB_RECORD_W:0] entries        [WB_RECORDS];
  logic    [WB_RECORD_W:0] commit_count;
  commit_t                 commit_queue   [WB_RECORDS];

  assign watch_state = dut.state_q[watch_record];
  assign watch_loaded = u_props.g_track[0].loaded_q;
  assign watch_accepted = u_props.g_track[0].accepted_q;
  assign watch_ring = u_props.g_track[0].ring_q;
  assign watch_count = u_props.g_track[0].count_q;
  assign watch_busy     = watch_state == REC_XREQ || watch_state == REC_XWAIT
                       || watch_state == REC_READY || watch_state == REC_SEND;

  // Commit queue from its head
  assign commit_count = dut.u_commit_fifo.count_q;

  always_comb begin
    for (int i = 0; i < WB_RECORDS; i++) begin
      commit_queue[i] = commit_t'(dut.u_commit_fifo.g_flop.storage_q[
          dut.u_commit_fifo.read_addr+WB_RECORD_W'(i)]);
    end
  end

  // Commit entries of each record
  always_comb begin
    for (int k = 0; k < WB_RECORDS; k++) begin
      entries[k] = '0;
      for (int i = 0; i < WB_RECORDS; i++) begin
        if ((WB_RECORD_W + 1)'(i) < commit_count && commit_queue[i].record == WB_RECORD_W'(k)) begin
          entries[k] = entries[k] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && CHECK_FACTS) begin
      assert (commit_count <= (WB_RECORD_W + 1)'(WB_RECORDS));
      assert (dut.u_commit_fifo.write_addr
              == dut.u_commit_fifo.read_addr + WB_RECORD_W'(commit_count));
      assert (!dut.xreq_valid_q || dut.state_q[dut.xreq_record_q] == REC_XREQ);
      assert (!(dut.egress_state_q == EGRESS_READ) || dut.state_q[dut.egress_record_q] == REC_READY);
      assert (!(dut.egress_state_q == EGRESS_REQ) || dut.state_q[dut.egress_record_q] == REC_SEND);
      assert (!(dut.egress_state_q == EGRESS_REQ)
              || (dut.egress_req_q.func == dut.func_q[dut.egress_record_q]
                  && dut.egress_req_q.byte_count
                     == BYTE_COUNT_W'({dut.count_q[dut.egress_record_q], 4'd0})
                  && dut.egress_commit_q.record == dut.egress_record_q
                  && dut.egress_commit_q.ring == dut.ring_q[dut.egress_record_q]
                  && dut.egress_commit_q.count == dut.count_q[dut.egress_record_q]
                  && !dut.egress_commit_q.error));
      assert (!watch_busy || (watch_loaded && dut.count_q[watch_record] == watch_count
                              && dut.ring_q[watch_record] == watch_ring));
      assert (watch_state != REC_RESERVED || !watch_loaded
              || (dut.load_valid_q && dut.load_q.record == watch_record));
      assert (!(dut.load_valid_q && dut.load_q.record == watch_record)
              || (watch_state == REC_RESERVED && watch_loaded && dut.load_q.count == watch_count
                  && dut.load_q.ring == watch_ring));
      assert (!(dut.take_valid_q && dut.take_record_q == watch_record)
              || (watch_state == REC_FREE && !watch_loaded));
      for (int s = 1; s < 5; s++) begin
        assert (!(check_valid_q[s] && check_record_q[s] == watch_record) || !watch_loaded);
      end
      assert (!record_avail || (dut.state_q[record_id] == REC_FREE && !dut.unpin_q[record_id]));
      assert (!dut.take_valid_q
              || (dut.state_q[dut.take_record_q] == REC_FREE && !dut.unpin_q[dut.take_record_q]));
      assert (check_valid_q[0] == dut.take_valid_q);
      assert (check_record_q[0] == dut.take_record_q);
      for (int s = 1; s < 5; s++) begin
        assert (!check_valid_q[s] || dut.state_q[check_record_q[s]] == REC_RESERVED);
        for (int t = 0; t < s; t++) begin
          assert (!(check_valid_q[s] && check_valid_q[t] && check_record_q[s] == check_record_q[t]));
        end
      end
      assert (!watch_accepted || (watch_state == REC_COMMIT && !watch_loaded));
      assert (!watch_accepted || entries[watch_record] == 1);
      assert (!(commit_valid_q[0] && commit_record_q[0] == watch_record) || !watch_accepted);
      assert (!(commit_valid_q[1] && commit_record_q[1] == watch_record) || !watch_accepted);
      for (int k = 0; k < WB_RECORDS; k++) begin
        assert (entries[k] <= 1);
        assert (entries[k] == 0 || dut.state_q[k] == REC_COMMIT);
        for (int s = 0; s < 2; s++) begin
          assert (!(commit_valid_q[s] && commit_record_q[s] == WB_RECORD_W'(k))
                  || (dut.state_q[k] == REC_COMMIT && entries[k] == 0));
        end
      end
      for (int i = 0; i < WB_RECORDS; i++) begin
        if ((WB_RECORD_W + 1)'(i) < commit_count && commit_queue[i].record == watch_record
            && !commit_queue[i].error) begin
          assert (watch_accepted && commit_queue[i].ring == watch_ring
                  && commit_queue[i].count == watch_count);
        end
      end
    end
  end

endmodule
