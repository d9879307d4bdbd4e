// =============================================================================
// hep_queue_mgr_handout.sv : waiting descriptor requests of RX DMA
// =============================================================================

module hep_queue_mgr_handout
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          clear_all,
  input  logic                          desc_req_valid,
  input  desc_req_t                     desc_req,
  output logic                          desc_req_ready,
  output logic      [       FUNC_W-1:0] lookup_func,
  output logic      [LOCAL_QUEUE_W-1:0] lookup_queue,
  input  logic      [      QUEUE_W-1:0] lookup_pair,
  input  logic                          lookup_hit,
  input  logic      [    NUM_RINGS-1:0] handout_ready,
  output logic                          handout_valid,
  output logic      [       RING_W-1:0] handout_ring,
  output logic      [     XL_CTX_W-1:0] handout_ctx,
  output logic      [       WAIT_W-1:0] handout_entry,
  output logic                          handout_refuse,
  input  logic                          handout_take,
  input  logic                          result_valid,
  input  logic      [       WAIT_W-1:0] result_entry,
  input  logic                          result_retry,
  output logic      [     NUM_FUNC-1:0] func_busy
);

  localparam int COUNT_W = $clog2(WAIT_ENTRIES + 1);

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic                    intake_valid_q;
  desc_req_t               intake_q;
  logic      [COUNT_W-1:0] count_q;

  assign desc_req_ready = rst_n && (32'(count_q) + 32'(intake_valid_q) < WAIT_ENTRIES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q <= 1'b0;
    end else begin
      intake_valid_q <= desc_req_valid && desc_req_ready && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_req_valid && desc_req_ready) intake_q <= desc_req;
  end

  assign lookup_func  = intake_q.func;
  assign lookup_queue = intake_q.queue;

  // ===========================================================================
  // Table with age order
  // ===========================================================================

  logic [WAIT_ENTRIES-1:0] valid_q;
  logic [WAIT_ENTRIES-1:0] inflight_q;
  logic [WAIT_ENTRIES-1:0] refuse_q;
  logic [      RING_W-1:0] ring_q          [WAIT_ENTRIES];
  logic [    XL_CTX_W-1:0] ctx_q           [WAIT_ENTRIES];
  logic [      FUNC_W-1:0] func_q          [WAIT_ENTRIES];
  logic [WAIT_ENTRIES-1:0] older_q         [WAIT_ENTRIES];
  logic [   NUM_RINGS-1:0] ring_inflight_q;
  logic [   NUM_RINGS-1:0] ready_q;

  // Free entry for the intake
  logic                    free_found;
  logic [      WAIT_W-1:0] free_entry;

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int i = WAIT_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_entry = WAIT_W'(i);
      end
    end
  end

  // Oldest eligible entry. Entries of one ring leave in arrival order
  // because only one of them is in the pipeline at a time.
  logic [WAIT_ENTRIES-1:0] eligible;
  logic [WAIT_ENTRIES-1:0] oldest;

  always_comb begin
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      eligible[i] = valid_q[i] && !inflight_q[i]
                 && (refuse_q[i] || (ready_q[ring_q[i]] && !ring_inflight_q[ring_q[i]]));
    end
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      oldest[i] = eligible[i] && ((eligible & older_q[i]) == '0);
    end
  end

  always_comb begin
    handout_valid = 1'b0;
    handout_entry = '0;
    for (int i = WAIT_ENTRIES - 1; i >= 0; i--) begin
      if (oldest[i]) begin
        handout_valid = 1'b1;
        handout_entry = WAIT_W'(i);
      end
    end
  end

  assign handout_ring   = ring_q[handout_entry];
  assign handout_ctx    = ctx_q[handout_entry];
  assign handout_refuse = refuse_q[handout_entry];

  logic insert;
  logic remove;

  assign insert = intake_valid_q && free_found;
  assign remove = result_valid && !result_retry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= '0;
      inflight_q      <= '0;
      refuse_q        <= '0;
      ring_inflight_q <= '0;
      ready_q         <= '0;
      count_q         <= '0;
      for (int i = 0; i < WAIT_ENTRIES; i++) begin
        ring_q[i]  <= '0;
        ctx_q[i]   <= '0;
        func_q[i]  <= '0;
        older_q[i] <= '0;
      end
    end else if (clear_all) begin
      valid_q         <= '0;
      inflight_q      <= '0;
      ring_inflight_q <= '0;
      count_q         <= '0;
    end else begin
      ready_q <= handout_ready;
      count_q <= count_q + COUNT_W'(insert) - COUNT_W'(remove);

      if (handout_take && handout_valid) begin
        inflight_q[handout_entry]              <= 1'b1;
        ring_inflight_q[ring_q[handout_entry]] <= 1'b1;
      end

      if (result_valid) begin
        inflight_q[result_entry]              <= 1'b0;
        ring_inflight_q[ring_q[result_entry]] <= 1'b0;
        if (!result_retry) valid_q[result_entry] <= 1'b0;
      end

      if (insert) begin
        valid_q[free_entry]  <= 1'b1;
        refuse_q[free_entry] <= !lookup_hit;
        ring_q[free_entry]   <= {1'b0, lookup_pair};
        ctx_q[free_entry]    <= intake_q.ctx;
        func_q[free_entry]   <= intake_q.func;
        older_q[free_entry]  <= valid_q & ~(remove ? (WAIT_ENTRIES'(1) << result_entry) : '0);
        for (int i = 0; i < WAIT_ENTRIES; i++) begin
          if (WAIT_W'(i) != free_entry) older_q[i][free_entry] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    func_busy = '0;
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      if (valid_q[i]) func_busy[func_q[i]] = 1'b1;
    end
  end

endmodule
