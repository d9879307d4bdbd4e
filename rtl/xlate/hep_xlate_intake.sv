// =============================================================================
// hep_xlate_intake.sv : two-entry lookup buffer of each client
// =============================================================================

module hep_xlate_intake
  import hep_pkg::*;
  import hep_xlate_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      client_xlate_req_valid[NUM_XL_CLIENTS],
  input  xlate_req_t                client_xlate_req      [NUM_XL_CLIENTS],
  output logic                      xlate_client_req_ready[NUM_XL_CLIENTS],
  output logic                      intake_pipe_valid     [NUM_XL_CLIENTS],
  output xlate_req_t                intake_pipe_req       [NUM_XL_CLIENTS],
  input  logic                      pipe_intake_take      [NUM_XL_CLIENTS],
  output logic       [NUM_FUNC-1:0] intake_pipe_busy
);

  // The ready of each client comes from a register, so the port has no path
  // through the pipeline's arbitration. Two entries keep one lookup a cycle
  // from each client.
  logic       [1:0] hold_valid_q[NUM_XL_CLIENTS];
  xlate_req_t       hold_q      [NUM_XL_CLIENTS] [2];
  logic             push        [NUM_XL_CLIENTS];

  always_comb begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      xlate_client_req_ready[c] = !hold_valid_q[c][1];
      push[c]                   = client_xlate_req_valid[c] && xlate_client_req_ready[c];
      intake_pipe_valid[c]      = hold_valid_q[c][0];
      intake_pipe_req[c]        = hold_q[c][0];
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        hold_valid_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        logic [1:0] valid;
        valid = hold_valid_q[c];
        if (pipe_intake_take[c]) begin
          valid = {1'b0, valid[1]};
        end
        if (push[c]) begin
          valid = valid[0] ? 2'b11 : 2'b01;
        end
        hold_valid_q[c] <= valid;
      end
    end
  end

  // The older entry is always entry 0
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      logic to_second;
      to_second = pipe_intake_take[c] ? hold_valid_q[c][1] : hold_valid_q[c][0];
      if (pipe_intake_take[c] && hold_valid_q[c][1]) begin
        hold_q[c][0] <= hold_q[c][1];
      end
      if (push[c] && !to_second) begin
        hold_q[c][0] <= client_xlate_req[c];
      end
      if (push[c] && to_second) begin
        hold_q[c][1] <= client_xlate_req[c];
      end
    end
  end

  // ===========================================================================
  // Functions with lookups held
  // ===========================================================================

  always_comb begin
    intake_pipe_busy = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        for (int e = 0; e < 2; e++) begin
          if (hold_valid_q[c][e] && (32'(hold_q[c][e].func) == f)) begin
            intake_pipe_busy[f] = 1'b1;
          end
        end
      end
    end
  end

endmodule
