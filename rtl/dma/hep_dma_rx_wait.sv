// =============================================================================
// hep_dma_rx_wait.sv : RX DMA contexts waiting for descriptor or translation
// =============================================================================

module hep_dma_rx_wait
  import hep_pkg::*;
  import hep_dma_rx_pkg::*;
#(
  parameter  int unsigned CONTEXTS = DMA_RX_CTX,
  localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  ctx_frame_t                   frame_q               [CONTEXTS],
  input  ctx_progress_t                progress_q            [CONTEXTS],
  input  logic                         alloc,
  input  logic          [   CTX_W-1:0] alloc_ctx,
  input  logic          [CONTEXTS-1:0] desc_rsp_taken,
  input  logic          [CONTEXTS-1:0] xlate_rsp_taken,
  input  logic                         finish_from_ctx,
  input  logic          [   CTX_W-1:0] finish_grant_ctx,
  output logic                         wait_end_desc_q,
  output logic          [  FUNC_W-1:0] wait_end_desc_func_q,
  output logic                         wait_end_xlate_q,
  output logic          [  FUNC_W-1:0] wait_end_xlate_func_q,
  output logic                         wait_end_finish_q,
  output logic          [  FUNC_W-1:0] wait_end_finish_func_q
);

  // A context waits from its allocation until its descriptor fails or leads
  // to no translation, or until the translation of its first page arrives.
  // A context that aborts before either ends its wait when it finishes. The
  // answers are looked at a cycle after they arrive, from the registered
  // state, which keeps the answer ports off these paths. Each kind of end
  // happens at most once a cycle.
  logic [CONTEXTS-1:0] waiting_q;
  logic [CONTEXTS-1:0] desc_answered_q;
  logic [CONTEXTS-1:0] xlate_answered_q;
  logic [CONTEXTS-1:0] desc_end;
  logic [CONTEXTS-1:0] xlate_end;
  logic                finish_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_answered_q  <= '0;
      xlate_answered_q <= '0;
    end else begin
      desc_answered_q  <= desc_rsp_taken;
      xlate_answered_q <= xlate_rsp_taken;
    end
  end

  // A context answered in the cycle before ends by its answer, not as it
  // finishes
  assign finish_end = finish_from_ctx && waiting_q[finish_grant_ctx] &&
                      !desc_answered_q[finish_grant_ctx] && !xlate_answered_q[finish_grant_ctx];

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    assign desc_end[c] = desc_answered_q[c] && waiting_q[c] && (progress_q[c].state != CTX_PIN_REQ);
    assign xlate_end[c] = xlate_answered_q[c] && waiting_q[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[c] <= 1'b0;
      end else if (alloc && (alloc_ctx == CTX_W'(c))) begin
        waiting_q[c] <= 1'b1;
      end else if (desc_end[c] || xlate_end[c] ||
                   (finish_from_ctx && (finish_grant_ctx == CTX_W'(c)))) begin
        waiting_q[c] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Ends of waits, by function
  // ===========================================================================

  // The ends reach the counts in the intake a cycle late, which only holds a
  // count high for that cycle
  logic [CTX_W-1:0] desc_end_ctx;
  logic [CTX_W-1:0] xlate_end_ctx;

  always_comb begin
    desc_end_ctx  = '0;
    xlate_end_ctx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      desc_end_ctx |= desc_end[c] ? CTX_W'(c) : '0;
      xlate_end_ctx |= xlate_end[c] ? CTX_W'(c) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_end_desc_q   <= 1'b0;
      wait_end_xlate_q  <= 1'b0;
      wait_end_finish_q <= 1'b0;
    end else begin
      wait_end_desc_q   <= |desc_end;
      wait_end_xlate_q  <= |xlate_end;
      wait_end_finish_q <= finish_end;
    end
  end

  always_ff @(posedge clk) begin
    if (|desc_end) begin
      wait_end_desc_func_q <= frame_q[desc_end_ctx].func;
    end
    if (|xlate_end) begin
      wait_end_xlate_func_q <= frame_q[xlate_end_ctx].func;
    end
    if (finish_end) begin
      wait_end_finish_func_q <= frame_q[finish_grant_ctx].func;
    end
  end

endmodule
