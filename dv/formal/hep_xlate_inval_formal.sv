// =============================================================================
// hep_xlate_inval_formal.sv : formal harness of hep_xlate_inval
// =============================================================================

module hep_xlate_inval_formal
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter int BOUND       = 64,
  parameter bit CHECK_BOUND = 1'b1,
  parameter int PINS        = 2,
  parameter int CMD_GAP     = 1,
  parameter int EGRESS_WAIT = 2,
  parameter bit FACTS       = 1'b1
) (
  input logic                    clk,
  input logic                    pf_reset,
  input logic                    pf_quiesce,
  input logic                    pf_master,
  input logic                    cmd_valid,
  input inv_cmd_t                cmd,
  input logic                    pipe_ready,
  input logic                    pipe_done_s2,
  input logic     [XL_CMD_W-1:0] pipe_cmd_s2,
  input logic     [    PINS-1:0] pipe_snapshot_s2,
  input logic     [    PINS-1:0] pipe_released,
  input logic                    record_ready,
  input logic                    data_ready
);

  localparam logic [1:0] SLOT_QUEUED = 2'd1;
  localparam logic [1:0] SLOT_PIPE = 2'd2;
  localparam logic [1:0] SLOT_WAIT = 2'd3;
  localparam int GAP_W = $clog2(CMD_GAP + 1);
  localparam int WAIT_W = $clog2(EGRESS_WAIT + 1);

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // Uninitialized and never written, so it holds one arbitrary slot
  logic [XL_CMD_W-1:0] watch_slot;

  always_ff @(posedge clk) watch_slot <= watch_slot;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  func_ctrl_t func_ctrl;
  logic       record_valid;
  logic       data_valid;
  logic       busy;

  always_comb begin
    func_ctrl                      = '0;
    func_ctrl.reset_req[PF_FUNC]   = pf_reset;
    func_ctrl.quiesce_req[PF_FUNC] = pf_quiesce;
    func_ctrl.bus_master[PF_FUNC]  = pf_master;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hep_xlate_inval #(
    .PIN_SLOTS(PINS)
  ) dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_func_ctrl         (func_ctrl),
    .regs_inval_cmd_valid  (cmd_valid),
    .regs_inval_cmd        (cmd),
    .inval_regs_discard    (),
    .inval_regs_free       (),
    .inval_pipe_valid      (),
    .inval_pipe_cmd        (),
    .pipe_inval_ready      (pipe_ready),
    .pipe_inval_done_s2    (pipe_done_s2),
    .pipe_inval_cmd_s2     (pipe_cmd_s2),
    .pipe_inval_snapshot_s2(pipe_snapshot_s2),
    .pipe_inval_released   (pipe_released),
    .inval_record_valid    (record_valid),
    .inval_record          (),
    .inval_record_ready    (record_ready),
    .inval_data_valid      (data_valid),
    .inval_data            (),
    .inval_data_ready      (data_ready),
    .inval_busy            (busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hep_xlate_inval_props #(
    .BOUND      (BOUND),
    .PIN_SLOTS  (PINS),
    .WATCH_ALL  (1'b0),
    .CHECK_BOUND(CHECK_BOUND)
  ) u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .pf_reset    (pf_reset),
    .pf_quiesce  (pf_quiesce),
    .pf_master   (pf_master),
    .slot_state  ({<<2{dut.state_q}}),
    .slot_snap   ({<<PINS{dut.snap_q}}),
    .record_busy (busy),
    .record_id   (dut.record_id_q),
    .watch_slot_i(watch_slot)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The pipeline reports each issued command once. Egress takes a record or
  // data beat within EGRESS_WAIT cycles. Commands come at most one in CMD_GAP
  // cycles. A PF reset follows the quiesce handshake, so no record is in
  // flight.

  logic [ GAP_W-1:0] gap_q;
  logic [WAIT_W-1:0] record_wait_q;
  logic [WAIT_W-1:0] data_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q         <= '0;
      record_wait_q <= '0;
      data_wait_q   <= '0;
    end else begin
      gap_q         <= cmd_valid ? GAP_W'(CMD_GAP - 1) : (gap_q != '0 ? gap_q - 1'b1 : '0);
      record_wait_q <= (record_valid && !record_ready) ? record_wait_q + 1'b1 : '0;
      data_wait_q   <= (data_valid && !data_ready) ? data_wait_q + 1'b1 : '0;
    end
  end

  always @(posedge clk) begin
    assume (!pipe_done_s2 || dut.state_q[pipe_cmd_s2] == SLOT_PIPE);
    assume (!pf_reset || !busy);
    assume (!cmd_valid || gap_q == '0);
    assume (!record_valid || record_ready || record_wait_q < WAIT_W'(EGRESS_WAIT));
    assume (!data_valid || data_ready || data_wait_q < WAIT_W'(EGRESS_WAIT));
  end

  // ===========================================================================
  // Issue queue facts
  // ===========================================================================
  // The queue between head and tail holds each queued slot exactly once, and
  // a record in flight belongs to a waiting slot with no pins left. These
  // facts are proved with the properties and make them inductive.

  logic [XL_CMD_CNT_W-1:0] queued_count;

  always_comb begin
    queued_count = '0;
    for (int k = 0; k < XL_CMDS; k++) begin
      queued_count = queued_count + XL_CMD_CNT_W'(dut.state_q[k] == SLOT_QUEUED);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (dut.queued_q == queued_count);
      assert (dut.tail_q == dut.head_q + XL_CMD_W'(dut.queued_q));
      assert (!(dut.record_busy_q && dut.data_busy_q));
      assert (!busy || (dut.state_q[dut.record_id_q] == SLOT_WAIT && dut.snap_q[dut.record_id_q] == '0));
      for (int i = 0; i < XL_CMDS; i++) begin
        if (XL_CMD_CNT_W'(i) < dut.queued_q) begin
          assert (dut.state_q[dut.order_q[dut.head_q+XL_CMD_W'(i)]] == SLOT_QUEUED);
          for (int j = i + 1; j < XL_CMDS; j++) begin
            if (XL_CMD_CNT_W'(j) < dut.queued_q) begin
              assert (dut.order_q[dut.head_q+XL_CMD_W'(i)] != dut.order_q[dut.head_q+XL_CMD_W'(j)]);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Record engine facts
  // ===========================================================================
  // While a record is in flight the arbiter points one past its slot. For
  // the watched slot, the age plus the longest wait still possible at the
  // longest egress waits stays below BOUND, and the records passed plus the
  // slots ahead in the round robin stay below XL_CMDS. Each step of the engine
  // takes at least one from the remaining wait, so these facts make
  // p_record_bound and p_record_turn inductive.

  localparam int RECORD_CYCLES = 3 + 2 * EGRESS_WAIT;
  localparam int LEFT_W = 16;

  logic                watch_ready;
  logic                watch_own;
  logic                watch_new;
  logic [XL_CMD_W-1:0] pointer;
  logic [XL_CMD_W-1:0] distance;
  logic [  LEFT_W-1:0] ahead;
  logic [  LEFT_W-1:0] left;
  logic [  LEFT_W-1:0] spent;
  logic [  LEFT_W-1:0] turns;

  assign watch_ready = u_props.g_watch.watch_ready;
  assign watch_own = busy && dut.record_id_q == watch_slot;
  assign watch_new = u_props.record_new && dut.record_id_q != watch_slot;
  assign pointer = dut.u_record_arbiter.pointer_q;
  assign distance = watch_slot - pointer;
  assign ahead = LEFT_W'(distance) * LEFT_W'(RECORD_CYCLES) + LEFT_W'(RECORD_CYCLES - 1);
  assign spent = LEFT_W'(u_props.g_watch.age_q);
  assign turns       = LEFT_W'(u_props.g_watch.passed_q) + LEFT_W'(watch_new)
                       + (watch_own ? '0 : LEFT_W'(distance));

  always_comb begin
    if (!busy) begin
      left = ahead;
    end else if (watch_own) begin
      left = record_valid ? LEFT_W'(2 * EGRESS_WAIT + 1) - LEFT_W'(record_wait_q)
                          : LEFT_W'(EGRESS_WAIT) - LEFT_W'(data_wait_q);
    end else begin
      left = ahead + (record_valid ? LEFT_W'(2 * EGRESS_WAIT + 2) - LEFT_W'(record_wait_q)
                                   : LEFT_W'(EGRESS_WAIT + 1) - LEFT_W'(data_wait_q));
    end
  end

  // A bounded check leaves these out, so that a fault is reported against
  // the property it breaks
  always @(posedge clk) begin
    if (rst_n && FACTS) begin
      assert (record_wait_q <= WAIT_W'(EGRESS_WAIT) && (record_valid || record_wait_q == '0));
      assert (data_wait_q <= WAIT_W'(EGRESS_WAIT) && (data_valid || data_wait_q == '0));
      assert (!busy || pointer == dut.record_id_q + 1'b1);
      assert (!watch_ready || turns < LEFT_W'(XL_CMDS));
      if (CHECK_BOUND) begin
        assert (!watch_ready || spent + left < LEFT_W'(BOUND));
      end
    end
  end

endmodule
