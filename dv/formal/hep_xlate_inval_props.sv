// =============================================================================
// hep_xlate_inval_props.sv : invalidation completion record bound
// =============================================================================

module hep_xlate_inval_props
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter int BOUND       = 511,
  parameter int PIN_SLOTS   = XL_PIN_SLOTS,
  parameter bit WATCH_ALL   = 1'b1,
  parameter bit CHECK_BOUND = 1'b1
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic                         pf_reset,
  input logic                         pf_quiesce,
  input logic                         pf_master,
  input logic [        2*XL_CMDS-1:0] slot_state,
  input logic [PIN_SLOTS*XL_CMDS-1:0] slot_snap,
  input logic                         record_busy,
  input logic [         XL_CMD_W-1:0] record_id,
  input logic [         XL_CMD_W-1:0] watch_slot_i
);

  localparam logic [1:0] SLOT_WAIT = 2'd3;
  localparam int AGE_W = $clog2(BOUND + 2);
  localparam int TURN_W = XL_CMD_CNT_W;

  // ===========================================================================
  // Slots whose pins are all released
  // ===========================================================================
  // A slot waits for its record from the first cycle in which it is in the
  // wait state with an empty snapshot, which is the cycle after the last
  // release of a pin in its snapshot. A PF quiesce and a clear PF Bus Master
  // Enable hold records back by design, so they restart the count.

  logic [XL_CMDS-1:0] released;
  logic [XL_CMDS-1:0] ready;

  always_comb begin
    for (int k = 0; k < XL_CMDS; k++) begin
      released[k] = slot_state[2*k+:2] == SLOT_WAIT && slot_snap[PIN_SLOTS*k+:PIN_SLOTS] == '0;
      ready[k]    = released[k] && pf_master && !pf_quiesce && !pf_reset;
    end
  end

  // ===========================================================================
  // Record starts
  // ===========================================================================
  // The engine is idle for at least one cycle between two records, so a
  // record is new in the first cycle of a busy run.

  logic record_busy_q;
  logic record_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) record_busy_q <= 1'b0;
    else record_busy_q <= record_busy;
  end

  assign record_new = record_busy && !record_busy_q;

  // A record starts only in a cycle after one with PF Bus Master Enable set
  logic pf_master_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pf_master_q <= 1'b0;
    else pf_master_q <= pf_master;
  end

  p_record_master :
  assert property (@(posedge clk) !rst_n || !record_new || pf_master_q);

  if (WATCH_ALL) begin : g_all
    logic [ AGE_W-1:0] age_q   [XL_CMDS];
    logic [TURN_W-1:0] passed_q[XL_CMDS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < XL_CMDS; k++) begin
          age_q[k]    <= '0;
          passed_q[k] <= '0;
        end
      end else begin
        for (int k = 0; k < XL_CMDS; k++) begin
          if (!ready[k]) age_q[k] <= '0;
          else if (age_q[k] != '1) age_q[k] <= age_q[k] + 1'b1;

          if (!ready[k]) passed_q[k] <= '0;
          else if (record_new && record_id != XL_CMD_W'(k) && passed_q[k] != '1) begin
            passed_q[k] <= passed_q[k] + 1'b1;
          end
        end
      end
    end

    for (genvar k = 0; k < XL_CMDS; k++) begin : g_slot
      if (CHECK_BOUND) begin : g_bound
        p_record_bound :
        assert property (@(posedge clk) !rst_n || !ready[k] || age_q[k] < AGE_W'(BOUND));
      end

      p_record_turn :
      assert property (@(posedge clk) !rst_n || !ready[k] || !record_new
        || record_id == XL_CMD_W'(k) || passed_q[k] < TURN_W'(XL_CMDS - 1));

      p_record_after_release :
      assert property (@(posedge clk) !rst_n || !record_busy || record_id != XL_CMD_W'(k)
        || released[k]);
    end
  end else begin : g_watch
    logic              watch_ready;
    logic [ AGE_W-1:0] age_q;
    logic [TURN_W-1:0] passed_q;

    assign watch_ready = ready[watch_slot_i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q    <= '0;
        passed_q <= '0;
      end else begin
        if (!watch_ready) age_q <= '0;
        else if (age_q != '1) age_q <= age_q + 1'b1;

        if (!watch_ready) passed_q <= '0;
        else if (record_new && record_id != watch_slot_i && passed_q != '1) begin
          passed_q <= passed_q + 1'b1;
        end
      end
    end

    if (CHECK_BOUND) begin : g_bound
      p_record_bound :
      assert property (@(posedge clk) !rst_n || !watch_ready || age_q < AGE_W'(BOUND));
    end

    p_record_turn :
    assert property (@(posedge clk) !rst_n || !watch_ready || !record_new
      || record_id == watch_slot_i || passed_q < TURN_W'(XL_CMDS - 1));

    p_record_after_release :
    assert property (@(posedge clk) !rst_n || !record_busy || record_id != watch_slot_i
      || released[watch_slot_i]);
  end

endmodule
