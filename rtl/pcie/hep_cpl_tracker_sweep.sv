// =============================================================================
// hep_cpl_tracker_sweep.sv : tag stamps and timeout sweep
// =============================================================================

module hep_cpl_tracker_sweep
  import hep_pkg::*;
#(
  parameter  int TAGS    = NUM_TAGS,
  parameter  int TIMER_W = 32,
  localparam int INDEX_W = $clog2(TAGS)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               pf_reset,
  // Tags whose read has left and expects data, tags in quarantine, tags
  // to stamp now
  input  logic [   TAGS-1:0] waiting_i,
  input  logic [   TAGS-1:0] quarantine_i,
  input  logic [   TAGS-1:0] stamp_i,
  // Timeout taken on the swept tag
  input  logic               take_i,
  input  logic [TIMER_W-1:0] timeout_i,
  // Swept tag, and whether its age has reached CPL_TIMEOUT
  output logic [INDEX_W-1:0] sweep_tag_o,
  output logic               aged_o
);

  // ===========================================================================
  // Timer and stamps
  // ===========================================================================
  // A tag is stamped when its read leaves, again at a timeout for the
  // quarantine, and at a PF reset that ends a read still waiting for data.

  logic [TIMER_W-1:0] now_q;
  logic [TIMER_W-1:0] tag_stamp_q [TAGS];
  logic [INDEX_W-1:0] sweep_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if ((pf_reset && waiting_i[t]) || stamp_i[t]) begin
        tag_stamp_q[t] <= now_q;
      end
    end
    if (take_i && !pf_reset) begin
      tag_stamp_q[sweep_tag_q] <= now_q;
    end
  end

  // ===========================================================================
  // Sweep
  // ===========================================================================
  // One tag is looked at every other cycle. Its stamp is read in the cycle
  // before it is sampled, and a stamp written in that cycle is taken as now.
  // A PF reset drops a check in flight, because its age predates the reset.

  logic [INDEX_W-1:0] sweep_q;
  logic               sweep_sample_q;
  logic [TIMER_W-1:0] sweep_stamp_q;
  logic               sweep_restamp;
  logic [TIMER_W-1:0] sweep_age_q;
  logic               sweep_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q        <= '0;
      sweep_sample_q <= 1'b0;
      sweep_check_q  <= 1'b0;
    end else if (pf_reset) begin
      sweep_sample_q <= 1'b0;
      sweep_check_q  <= 1'b0;
    end else begin
      sweep_sample_q <= !sweep_sample_q;
      sweep_check_q  <= 1'b0;
      if (sweep_sample_q) begin
        sweep_q       <= (sweep_q == INDEX_W'(TAGS - 1)) ? '0 : sweep_q + 1'b1;
        sweep_check_q <= waiting_i[sweep_q] || quarantine_i[sweep_q];
      end
    end
  end

  assign sweep_restamp = (pf_reset && waiting_i[sweep_q])
                       || (take_i && !pf_reset && (sweep_tag_q == sweep_q))
                       || stamp_i[sweep_q];

  // The age is taken against the time of the stamp read, from a copy of the
  // timer next to the subtract, because the timer itself feeds every stamp.
  // It is one cycle short, so a timeout is never taken early.
  logic [TIMER_W-1:0] sweep_now_q;

  always_ff @(posedge clk) begin
    sweep_tag_q   <= sweep_q;
    sweep_stamp_q <= sweep_restamp ? now_q : tag_stamp_q[sweep_q];
    sweep_now_q   <= now_q;
    sweep_age_q   <= sweep_now_q - sweep_stamp_q;
  end

  assign sweep_tag_o = sweep_tag_q;
  assign aged_o      = sweep_check_q && sweep_age_q >= timeout_i;

endmodule
