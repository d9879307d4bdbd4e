// =============================================================================
// hep_cpl_tracker_outstanding.sv : outstanding reads of each function
// =============================================================================

module hep_cpl_tracker_outstanding
  import hep_pkg::*;
#(
  parameter int FUNCS   = NUM_FUNC,
  parameter int COUNT_W = 8
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      pf_reset,
  input  func_ctrl_t                cfg_func_ctrl,
  // Registered grants, a cycle after the grant, and finishes
  input  logic                      grant_i            [NUM_CPL_CLIENTS],
  input  logic       [  FUNC_W-1:0] grant_func_i       [NUM_CPL_CLIENTS],
  input  logic                      finish_i,
  input  logic       [  FUNC_W-1:0] finish_func_i,
  output logic       [ COUNT_W-1:0] outstanding_o      [          FUNCS],
  output logic       [NUM_FUNC-1:0] cpl_cfg_outstanding,
  output logic       [NUM_FUNC-1:0] cpl_cfg_quiesce_ack,
  output logic       [NUM_FUNC-1:0] cpl_cfg_reset_ack
);

  // ===========================================================================
  // Counts
  // ===========================================================================
  // A read counts as outstanding until its done event has been given, so a
  // function reset waits for the event and cannot cut it off. A grant enters
  // the count a cycle after the grant, because the request arrives late. A
  // client acknowledges a quiesce only after its last grant, and the
  // acknowledge is registered twice before step 3 reads the count, so no
  // read is missed. A finish leaves the count one cycle after its done
  // event, which keeps the tag table lookup of its function off the
  // counters. The read then counts one cycle longer, never shorter.

  logic [COUNT_W-1:0] outstanding_q       [FUNCS];
  logic               finish_count_q;
  logic [ FUNC_W-1:0] finish_count_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_count_q <= 1'b0;
    end else begin
      finish_count_q <= finish_i && !pf_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_i) begin
      finish_count_func_q <= finish_func_i;
    end
  end

  // Grants and finishes of each function, from one-hot decodes of their
  // function numbers
  logic [2**FUNC_W-1:0] grant_by_func  [NUM_CPL_CLIENTS];
  logic [2**FUNC_W-1:0] finish_by_func;
  logic [          1:0] grant_count    [          FUNCS];

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      grant_by_func[c] = grant_i[c] ? (2 ** FUNC_W)'(1) << grant_func_i[c] : '0;
    end
    finish_by_func = finish_count_q ? (2 ** FUNC_W)'(1) << finish_count_func_q : '0;
    for (int f = 0; f < FUNCS; f++) begin
      grant_count[f] = 2'(grant_by_func[0][f]) + 2'(grant_by_func[1][f]) + 2'(grant_by_func[2][f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        outstanding_q[f] <= '0;
      end
    end else if (pf_reset) begin
      for (int f = 0; f < FUNCS; f++) begin
        outstanding_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        outstanding_q[f] <= outstanding_q[f] + COUNT_W'(grant_count[f]) - COUNT_W'(finish_by_func[f]);
      end
    end
  end

  assign outstanding_o = outstanding_q;

  always_comb begin
    cpl_cfg_outstanding = '0;
    for (int f = 0; f < FUNCS; f++) begin
      cpl_cfg_outstanding[f] = outstanding_q[f] != '0;
    end
  end

  // ===========================================================================
  // Acknowledges
  // ===========================================================================

  // The tracker frees orphaned tags by itself, so it acknowledges at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_cfg_quiesce_ack <= '0;
      cpl_cfg_reset_ack   <= '0;
    end else begin
      cpl_cfg_quiesce_ack <= cfg_func_ctrl.quiesce_req;
      cpl_cfg_reset_ack   <= cfg_func_ctrl.reset_req;
    end
  end

endmodule
