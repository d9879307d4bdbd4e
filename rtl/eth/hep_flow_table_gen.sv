// =============================================================================
// hep_flow_table_gen.sv : flow generations and function resets
// =============================================================================

module hep_flow_table_gen
  import hep_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic       [NUM_FUNC-1:0]                 cfg_reset_req,
  input  logic       [NUM_FUNC-1:0]                 func_reset,
  output logic       [NUM_FUNC-1:0]                 flow_cfg_reset_ack,
  input  logic                                      engine_gen_sweep_start,
  input  logic                                      engine_gen_pass_end,
  input  logic                                      engine_gen_flush,
  input  logic                                      engine_gen_flush_done,
  output logic       [NUM_FUNC-1:0][FLOW_GEN_W-1:0] gen_engine_gen,
  output logic                                      gen_engine_sweep_needed,
  output logic                                      gen_engine_sweep_urgent,
  output logic       [NUM_FUNC-1:0]                 func_clear
);

  logic                                flr;
  logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] gen_q;

  assign flr = func_reset[PF_FUNC];

  // A generation value is reused only after a full sweep pass has cleared
  // every entry that carries it. A raise that would reuse a value still in
  // the table waits, and the sweep then claims its reserved slots.
  logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] start_gen_q;
  logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] oldest_gen_q;
  logic [NUM_FUNC-1:0]                 stale_live_q;
  logic [NUM_FUNC-1:0]                 reset_done_q;
  logic [NUM_FUNC-1:0]                 raise_allowed;
  logic [NUM_FUNC-1:0]                 raise;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      raise_allowed[f] = !(stale_live_q[f] && (gen_q[f] + 1'b1 == oldest_gen_q[f]));
      raise[f] = (f != PF_FUNC) && !flr && func_reset[f] && !reset_done_q[f] &&
                 raise_allowed[f];
    end
  end

  assign gen_engine_sweep_needed = |stale_live_q;

  // Registered, because it reaches the lookup ready output through the
  // engine's busy flag. The engine's own requests make it busy meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_engine_sweep_urgent <= 1'b0;
    end else begin
      gen_engine_sweep_urgent <= |(func_reset & ~reset_done_q & ~raise_allowed);
    end
  end

  logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] gen_next;
  logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] oldest_gen_next;
  logic [NUM_FUNC-1:0]                 stale_live_next;

  always_comb begin
    gen_next        = gen_q;
    oldest_gen_next = oldest_gen_q;
    stale_live_next = stale_live_q;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (engine_gen_pass_end) begin
        stale_live_next[f] = (start_gen_q[f] != gen_q[f]);
        oldest_gen_next[f] = start_gen_q[f];
      end
      if (raise[f]) begin
        gen_next[f] = gen_q[f] + 1'b1;
        if (!stale_live_next[f]) begin
          oldest_gen_next[f] = gen_q[f];
        end
        stale_live_next[f] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q        <= '0;
      start_gen_q  <= '0;
      oldest_gen_q <= '0;
      stale_live_q <= '0;
    end else if (flr) begin
      gen_q        <= '0;
      start_gen_q  <= '0;
      oldest_gen_q <= '0;
      stale_live_q <= '0;
    end else begin
      gen_q        <= gen_next;
      oldest_gen_q <= oldest_gen_next;
      stale_live_q <= stale_live_next;
      if (engine_gen_sweep_start) begin
        start_gen_q <= gen_q;
      end
    end
  end

  // The acknowledge also takes the request from the port, so that it falls
  // in the cycle after the request does. The registered copy keeps it low
  // for a request that rises again before the done flag has cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done_q       <= '0;
      flow_cfg_reset_ack <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (!func_reset[f]) begin
          reset_done_q[f] <= 1'b0;
        end else if (raise[f] || engine_gen_flush_done) begin
          reset_done_q[f] <= 1'b1;
        end
      end
      flow_cfg_reset_ack <= cfg_reset_req & func_reset & reset_done_q;
    end
  end

  assign gen_engine_gen = gen_q;
  assign func_clear     = raise | {NUM_FUNC{engine_gen_flush}};

endmodule
