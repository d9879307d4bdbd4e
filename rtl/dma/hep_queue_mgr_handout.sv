// =============================================================================
// hep_queue_mgr_handout.sv : waiting descriptor requests of RX DMA
// =============================================================================

module hep_queue_mgr_handout
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int RINGS = NUM_RINGS
) (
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
  input  logic      [        RINGS-1:0] handout_ready,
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
  localparam int RING_PICK_W = $clog2(RINGS);

  // ===========================================================================
  // Intake
  // ===========================================================================

  // The queue lookup of a request is registered before it enters the table
  logic                     intake_valid_q;
  desc_req_t                intake_q;
  logic                     lookup_valid_q;
  logic      [XL_CTX_W-1:0] lookup_ctx_q;
  logic      [  FUNC_W-1:0] lookup_func_q;
  logic                     lookup_hit_q;
  logic      [ QUEUE_W-1:0] lookup_pair_q;
  logic      [ COUNT_W-1:0] count_q;
  logic                     intake_open_q;

  // The ready leaves from this flop rather than from rst_n, which arrives with
  // an input's budget. Requests are taken from the second cycle after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open_q <= 1'b0;
    end else begin
      intake_open_q <= 1'b1;
    end
  end

  assign desc_req_ready = intake_open_q
                       && (32'(count_q) + 32'(intake_valid_q) + 32'(lookup_valid_q) < WAIT_ENTRIES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q <= 1'b0;
      lookup_valid_q <= 1'b0;
    end else begin
      intake_valid_q <= desc_req_valid && desc_req_ready && !clear_all;
      lookup_valid_q <= intake_valid_q && !clear_all;
    end
  end

  // The request is taken in every cycle and read only under intake_valid_q,
  // so that the port's valid does not become its load enable
  always_ff @(posedge clk) begin
    intake_q <= desc_req;
    if (intake_valid_q) begin
      lookup_ctx_q  <= intake_q.ctx;
      lookup_func_q <= intake_q.func;
      lookup_hit_q  <= lookup_hit;
      lookup_pair_q <= lookup_pair;
    end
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
  logic [       RINGS-1:0] ring_inflight_q;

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

  // A ring's in-flight flag is set two cycles after its take, so the pick
  // passes over the ring taken in the cycle before.
  logic                    taken_valid_q;
  logic [      RING_W-1:0] taken_ring_q;

  // Each entry keeps its ring's ready and in-flight flags in registers of its
  // own, so that the pick reads no ring table.
  logic [WAIT_ENTRIES-1:0] entry_ready_q;
  logic [WAIT_ENTRIES-1:0] entry_busy_q;

  always_comb begin
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      eligible[i] = valid_q[i] && !inflight_q[i]
                 && (refuse_q[i] || (entry_ready_q[i] && !entry_busy_q[i]
                                     && !(taken_valid_q && ring_q[i] == taken_ring_q)));
    end
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      oldest[i] = eligible[i] && ((eligible & older_q[i]) == '0);
    end
  end

  // The order is total, so at most one entry is oldest
  logic                offer_valid;
  logic [  WAIT_W-1:0] offer_entry;
  logic [  RING_W-1:0] offer_ring;
  logic [XL_CTX_W-1:0] offer_ctx;
  logic                offer_refuse;

  always_comb begin
    offer_entry  = '0;
    offer_ring   = '0;
    offer_ctx    = '0;
    offer_refuse = 1'b0;
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      offer_entry  = offer_entry | (oldest[i] ? WAIT_W'(i) : '0);
      offer_ring   = offer_ring | (oldest[i] ? ring_q[i] : '0);
      offer_ctx    = offer_ctx | (oldest[i] ? ctx_q[i] : '0);
      offer_refuse = offer_refuse | (oldest[i] && refuse_q[i]);
    end
  end

  assign offer_valid = oldest != '0;

  // The pick is registered before the select sees it. An offered entry is
  // neither in flight nor removed before it is shown, but a take in the cycle
  // before may have taken it or its ring, so the offer waits a cycle then.
  logic                offer_valid_q;
  logic [  WAIT_W-1:0] offer_entry_q;
  logic [  RING_W-1:0] offer_ring_q;
  logic [XL_CTX_W-1:0] offer_ctx_q;
  logic                offer_refuse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else begin
      offer_valid_q <= offer_valid && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_valid) begin
      offer_entry_q  <= offer_entry;
      offer_ring_q   <= offer_ring;
      offer_ctx_q    <= offer_ctx;
      offer_refuse_q <= offer_refuse;
    end
  end

  assign handout_valid  = offer_valid_q && !taken_valid_q;
  assign handout_entry  = offer_entry_q;
  assign handout_ring   = offer_ring_q;
  assign handout_ctx    = offer_ctx_q;
  assign handout_refuse = offer_refuse_q;

  logic              insert;
  logic              remove;

  logic [ RINGS-1:0] ring_inflight_next;
  logic [RING_W-1:0] ring_next          [WAIT_ENTRIES];

  assign insert = lookup_valid_q && free_found;
  assign remove = result_valid && !result_retry;

  always_comb begin
    ring_inflight_next = ring_inflight_q;
    if (taken_valid_q) ring_inflight_next[RING_PICK_W'(taken_ring_q)] = 1'b1;
    if (result_valid) ring_inflight_next[RING_PICK_W'(ring_q[result_entry])] = 1'b0;
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      ring_next[i] = (insert && free_entry == WAIT_W'(i)) ? {1'b0, lookup_pair_q} : ring_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ready_q <= '0;
      entry_busy_q  <= '0;
    end else begin
      for (int i = 0; i < WAIT_ENTRIES; i++) begin
        entry_ready_q[i] <= handout_ready[RING_PICK_W'(ring_next[i])];
        entry_busy_q[i]  <= !clear_all && ring_inflight_next[RING_PICK_W'(ring_next[i])];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= '0;
      inflight_q      <= '0;
      refuse_q        <= '0;
      ring_inflight_q <= '0;
      count_q         <= '0;
      taken_valid_q   <= 1'b0;
      taken_ring_q    <= '0;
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
      taken_valid_q   <= 1'b0;
    end else begin
      taken_valid_q   <= handout_take && handout_valid;
      count_q         <= count_q + COUNT_W'(insert) - COUNT_W'(remove);
      ring_inflight_q <= ring_inflight_next;

      if (handout_take && handout_valid) inflight_q[handout_entry] <= 1'b1;

      if (result_valid) begin
        inflight_q[result_entry] <= 1'b0;
        if (!result_retry) valid_q[result_entry] <= 1'b0;
      end

      if (handout_take && handout_valid) taken_ring_q <= handout_ring;

      if (insert) begin
        valid_q[free_entry]  <= 1'b1;
        refuse_q[free_entry] <= !lookup_hit_q;
        ring_q[free_entry]   <= {1'b0, lookup_pair_q};
        ctx_q[free_entry]    <= lookup_ctx_q;
        func_q[free_entry]   <= lookup_func_q;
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
    if (lookup_valid_q) func_busy[lookup_func_q] = 1'b1;
  end

endmodule
