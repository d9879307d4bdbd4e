// =============================================================================
// hep_xlate_gen.sv : IOTLB generations and scrub sweep
// =============================================================================

module hep_xlate_gen
  import hep_pkg::*;
  import hep_xlate_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  func_ctrl_t                              cfg_func_ctrl,
  input  logic                                    pipe_gen_init_active,
  input  logic                                    pipe_gen_raise_s2,
  input  logic       [  FUNC_W-1:0]               pipe_gen_raise_func_s2,
  input  logic                                    pipe_gen_reset_raise_s2,
  input  logic                                    pipe_gen_scrub_take,
  input  logic                                    pipe_gen_sweep_end_s2,
  output logic       [NUM_FUNC-1:0][XL_GEN_W-1:0] gen_pipe_gen,
  output logic       [NUM_FUNC-1:0]               gen_pipe_raise_ok,
  output logic       [NUM_FUNC-1:0]               gen_pipe_command_ok,
  output logic                                    gen_pipe_scrub_ready,
  output logic                                    gen_pipe_scrub_due,
  output logic       [XL_SET_W-1:0]               gen_pipe_scrub_set,
  output logic       [NUM_FUNC-1:0]               gen_pipe_raised
);

  // ===========================================================================
  // Generations
  // ===========================================================================

  // Entries of function f carry generations in the cyclic interval from
  // low_q[f] to gen_q[f]. A sweep started when target_q was taken removes
  // every generation older than target_q, so a raise never wraps onto a
  // generation that an entry may still carry. Invalidation commands may use
  // only the lower half of the interval, and the rest is kept for resets,
  // which are too far apart to fill it within two sweep passes.
  localparam logic [XL_GEN_W-1:0] COMMAND_SPAN = XL_GEN_W'(1) << (XL_GEN_W - 1);
  localparam int SCRUB_WAIT_W = 3;
  localparam logic [SCRUB_WAIT_W-1:0] SCRUB_WAIT_MAX = SCRUB_WAIT_W'(4);

  logic [NUM_FUNC-1:0][XL_GEN_W-1:0] gen_q;
  logic [NUM_FUNC-1:0][XL_GEN_W-1:0] low_q;
  logic [NUM_FUNC-1:0][XL_GEN_W-1:0] target_q;
  logic [NUM_FUNC-1:0]               raised_q;
  logic                              sweep_q;
  logic                              sweep_issued_q;
  logic [XL_SET_W-1:0]               scrub_set_q;
  logic                              sweep_needed;
  logic                              sweep_start;

  always_comb begin
    sweep_needed = 1'b0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      gen_pipe_raise_ok[f]   = (gen_q[f] + 1'b1) != low_q[f];
      gen_pipe_command_ok[f] = (gen_q[f] - low_q[f]) < COMMAND_SPAN;
      if (low_q[f] != gen_q[f]) begin
        sweep_needed = 1'b1;
      end
    end
  end

  assign sweep_start = !pipe_gen_init_active && !sweep_q && sweep_needed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q    <= '0;
      low_q    <= '0;
      target_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (pipe_gen_raise_s2 && (32'(pipe_gen_raise_func_s2) == f)) begin
          gen_q[f] <= gen_q[f] + 1'b1;
        end
      end
      if (sweep_start) begin
        target_q <= gen_q;
      end
      if (pipe_gen_sweep_end_s2) begin
        low_q <= target_q;
      end
    end
  end

  assign gen_pipe_gen = gen_q;

  // ===========================================================================
  // Scrub position
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q        <= 1'b0;
      sweep_issued_q <= 1'b0;
      scrub_set_q    <= '0;
    end else begin
      if (sweep_start) begin
        sweep_q        <= 1'b1;
        sweep_issued_q <= 1'b0;
        scrub_set_q    <= '0;
      end else if (pipe_gen_scrub_take) begin
        scrub_set_q <= scrub_set_q + 1'b1;
        if (scrub_set_q == '1) begin
          sweep_issued_q <= 1'b1;
        end
      end
      if (pipe_gen_sweep_end_s2) begin
        sweep_q        <= 1'b0;
        sweep_issued_q <= 1'b0;
      end
    end
  end

  assign gen_pipe_scrub_ready = sweep_q && !sweep_issued_q;

  // Cycles that the next scrub has waited for S0
  logic [SCRUB_WAIT_W-1:0] scrub_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= '0;
    end else if (!gen_pipe_scrub_ready || pipe_gen_scrub_take) begin
      scrub_wait_q <= '0;
    end else if (scrub_wait_q != SCRUB_WAIT_MAX) begin
      scrub_wait_q <= scrub_wait_q + 1'b1;
    end
  end

  assign gen_pipe_scrub_due = gen_pipe_scrub_ready && (scrub_wait_q == SCRUB_WAIT_MAX);
  assign gen_pipe_scrub_set = scrub_set_q;

  // ===========================================================================
  // Reset raises
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raised_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (!cfg_func_ctrl.reset_req[f]) begin
          raised_q[f] <= 1'b0;
        end else if (pipe_gen_reset_raise_s2 && (32'(pipe_gen_raise_func_s2) == f)) begin
          raised_q[f] <= 1'b1;
        end
      end
    end
  end

  assign gen_pipe_raised = raised_q;

endmodule
