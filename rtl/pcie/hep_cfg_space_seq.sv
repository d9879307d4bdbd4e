// =============================================================================
// hep_cfg_space_seq.sv : function reset sequencer
// =============================================================================

module hep_cfg_space_seq
  import hep_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic [  NUM_VF-1:0] cfg_seq_vf_flr,
  input  logic                cfg_seq_vf_disable,
  input  logic                cfg_seq_pf_flr,
  input  logic                pcie_hot_reset,
  input  logic [NUM_FUNC-1:0] unit_cfg_quiesce_ack[NUM_ACK_UNITS],
  input  logic [NUM_FUNC-1:0] unit_cfg_reset_ack  [NUM_ACK_UNITS],
  input  logic [NUM_FUNC-1:0] cpl_cfg_outstanding,
  output logic [NUM_FUNC-1:0] seq_quiesce_req,
  output logic [NUM_FUNC-1:0] seq_quiesced,
  output logic [NUM_FUNC-1:0] seq_reset_req,
  output logic [NUM_FUNC-1:0] seq_in_reset,
  output logic [  NUM_VF-1:0] seq_vf_clear,
  output logic                seq_pf_clear,
  output logic                seq_hot_clear
);

  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_QUIESCE = 3'd1,
    SEQ_DRAIN   = 3'd2,
    SEQ_RESET   = 3'd3,
    SEQ_RELEASE = 3'd4
  } seq_state_e;

  // ===========================================================================
  // Acknowledge reduction
  // ===========================================================================

  logic [NUM_FUNC-1:0] quiesce_ack_all;
  logic [NUM_FUNC-1:0] reset_ack_all;
  logic [NUM_FUNC-1:0] ack_any;
  logic [NUM_FUNC-1:0] quiesce_ack_all_q;
  logic [NUM_FUNC-1:0] reset_ack_all_q;
  logic [NUM_FUNC-1:0] ack_any_q;

  always_comb begin
    quiesce_ack_all = '1;
    reset_ack_all   = '1;
    ack_any         = '0;
    for (int unit = 0; unit < NUM_ACK_UNITS; unit++) begin
      quiesce_ack_all = quiesce_ack_all & unit_cfg_quiesce_ack[unit];
      reset_ack_all   = reset_ack_all & unit_cfg_reset_ack[unit];
      ack_any         = ack_any | unit_cfg_quiesce_ack[unit] | unit_cfg_reset_ack[unit];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_ack_all_q <= '0;
      reset_ack_all_q   <= '0;
      ack_any_q         <= '0;
    end else begin
      quiesce_ack_all_q <= quiesce_ack_all;
      reset_ack_all_q   <= reset_ack_all;
      ack_any_q         <= ack_any;
    end
  end

  // Outstanding reads are registered before the drain test, because the PF
  // clear that follows it fans out to most registers of the configuration
  // space. No read starts after the quiesce acknowledges, so the flag can
  // only fall while a function drains.
  logic [NUM_FUNC-1:0] outstanding_q;
  logic                outstanding_none_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q      <= '0;
      outstanding_none_q <= 1'b1;
    end else begin
      outstanding_q      <= cpl_cfg_outstanding;
      outstanding_none_q <= (cpl_cfg_outstanding == '0);
    end
  end

  // ===========================================================================
  // PF and hot reset
  // ===========================================================================

  // Every function runs the steps together, so reset_req[0] rises with all bits
  seq_state_e              pf_state_q;
  seq_state_e              pf_state_next;
  logic                    pf_pending_q;
  logic                    hot_pending_q;
  logic                    hot_active_q;
  logic                    pf_start;
  logic                    pf_busy;
  logic       [NUM_VF-1:0] vf_idle;

  assign pf_start = pf_pending_q && (pf_state_q == SEQ_IDLE) && (&vf_idle);
  assign pf_busy  = pf_pending_q || (pf_state_q != SEQ_IDLE);

  always_comb begin
    pf_state_next = pf_state_q;
    case (pf_state_q)
      SEQ_IDLE:    if (pf_start) pf_state_next = SEQ_QUIESCE;
      SEQ_QUIESCE: if (&quiesce_ack_all_q) pf_state_next = SEQ_DRAIN;
      SEQ_DRAIN:   if (outstanding_none_q) pf_state_next = SEQ_RESET;
      SEQ_RESET:   if (&reset_ack_all_q) pf_state_next = SEQ_RELEASE;
      SEQ_RELEASE: if (ack_any_q == '0) pf_state_next = SEQ_IDLE;
      default:     pf_state_next = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_state_q <= SEQ_IDLE;
    end else begin
      pf_state_q <= pf_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_pending_q <= 1'b0;
    end else if (cfg_seq_pf_flr || pcie_hot_reset) begin
      pf_pending_q <= 1'b1;
    end else if (pf_start) begin
      pf_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_pending_q <= 1'b0;
    end else if (pcie_hot_reset) begin
      hot_pending_q <= 1'b1;
    end else if (pf_start) begin
      hot_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_active_q <= 1'b0;
    end else if (pf_start) begin
      hot_active_q <= hot_pending_q;
    end
  end

  assign seq_pf_clear  = (pf_state_q == SEQ_DRAIN) && (pf_state_next == SEQ_RESET);
  assign seq_hot_clear = seq_pf_clear && hot_active_q;

  // ===========================================================================
  // VF resets
  // ===========================================================================

  seq_state_e              vf_state_q   [NUM_VF];
  seq_state_e              vf_state_next[NUM_VF];
  logic       [NUM_VF-1:0] vf_pending_q;
  logic       [NUM_VF-1:0] vf_start;

  for (genvar vf = 0; vf < NUM_VF; vf++) begin : g_vf
    localparam int Func = vf + 1;

    assign vf_idle[vf]  = (vf_state_q[vf] == SEQ_IDLE);
    assign vf_start[vf] = vf_pending_q[vf] && vf_idle[vf] && !pf_busy;

    always_comb begin
      vf_state_next[vf] = vf_state_q[vf];
      case (vf_state_q[vf])
        SEQ_IDLE:    if (vf_start[vf]) vf_state_next[vf] = SEQ_QUIESCE;
        SEQ_QUIESCE: if (quiesce_ack_all_q[Func]) vf_state_next[vf] = SEQ_DRAIN;
        SEQ_DRAIN:   if (!outstanding_q[Func]) vf_state_next[vf] = SEQ_RESET;
        SEQ_RESET:   if (reset_ack_all_q[Func]) vf_state_next[vf] = SEQ_RELEASE;
        SEQ_RELEASE: if (!ack_any_q[Func]) vf_state_next[vf] = SEQ_IDLE;
        default:     vf_state_next[vf] = SEQ_IDLE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vf_state_q[vf] <= SEQ_IDLE;
      end else begin
        vf_state_q[vf] <= vf_state_next[vf];
      end
    end

    // A PF reset covers every pending VF reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vf_pending_q[vf] <= 1'b0;
      end else if (cfg_seq_vf_flr[vf] || cfg_seq_vf_disable) begin
        vf_pending_q[vf] <= 1'b1;
      end else if (vf_start[vf] || pf_start) begin
        vf_pending_q[vf] <= 1'b0;
      end
    end

    assign seq_vf_clear[vf] = (vf_state_q[vf] == SEQ_DRAIN) && (vf_state_next[vf] == SEQ_RESET);

    assign seq_quiesce_req[Func] = (pf_state_q inside {SEQ_QUIESCE, SEQ_DRAIN, SEQ_RESET}) ||
                                   (vf_state_q[vf] inside {SEQ_QUIESCE, SEQ_DRAIN, SEQ_RESET});
    assign seq_quiesced[Func]    = (pf_state_q inside {SEQ_DRAIN, SEQ_RESET}) ||
                                   (vf_state_q[vf] inside {SEQ_DRAIN, SEQ_RESET});
    assign seq_reset_req[Func] = (pf_state_q == SEQ_RESET) || (vf_state_q[vf] == SEQ_RESET);
    assign seq_in_reset[Func] = pf_busy || vf_pending_q[vf] || !vf_idle[vf];
  end

  // ===========================================================================
  // PF outputs
  // ===========================================================================

  assign seq_quiesce_req[PF_FUNC] = pf_state_q inside {SEQ_QUIESCE, SEQ_DRAIN, SEQ_RESET};
  assign seq_quiesced[PF_FUNC]    = pf_state_q inside {SEQ_DRAIN, SEQ_RESET};
  assign seq_reset_req[PF_FUNC]   = (pf_state_q == SEQ_RESET);
  assign seq_in_reset[PF_FUNC]    = pf_busy;

endmodule
