// =============================================================================
// hep_queue_mgr_ring_scan.sv : idle and writeback timer scan
// =============================================================================

module hep_queue_mgr_ring_scan
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter  int RINGS       = NUM_RINGS,
  localparam int RING_PICK_W = $clog2(RINGS)
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic [            19:0] now_q,
  input  logic [  WB_TIMER_W-1:0] wb_timer,
  input  logic [     STAMP_W-1:0] idle_period,
  input  logic [       RINGS-1:0] blocked,
  input  logic [       RINGS-1:0] drain_q,
  input  logic [       RINGS-1:0] wb_armed_q,
  input  logic [     STAMP_W-1:0] wb_stamp_q        [RINGS],
  input  logic [     STAMP_W-1:0] idle_stamp_q      [RINGS],
  input  logic [RING_COUNT_W-1:0] chunk_count_q     [RINGS],
  input  logic [RING_COUNT_W-1:0] read_count_q      [RINGS],
  input  logic                    idle_stamp_write,
  input  logic                    commit_stamp_write,
  input  logic [      RING_W-1:0] stage_ring,
  input  logic                    done_arm_valid,
  input  logic [      RING_W-1:0] done_arm_ring,
  output logic [       RINGS-1:0] scan_idle,
  output logic [       RINGS-1:0] scan_expire
);

  localparam int COUNT_W = RING_COUNT_W;
  localparam int SCAN_RINGS = (RINGS >= 16) ? 8 : RINGS / 2;
  localparam int SCAN_W = $clog2(SCAN_RINGS);
  localparam int SCAN_STEPS = RINGS / SCAN_RINGS;

  logic [$clog2(SCAN_STEPS)-1:0] scan_q;
  logic [                  19:0] scan_now_q;

  // The scan compares against the time of the previous cycle, which has its
  // own register because the current time fans out to every ring's stamps.
  // The group counts down, so that synthesis cannot merge it with the low
  // bits of the time, whose carry chain would then start at the stamp read
  // select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q     <= '0;
      scan_now_q <= '0;
    end else begin
      scan_q     <= scan_q - 1'b1;
      scan_now_q <= now_q;
    end
  end

  // The stamps of the scanned rings are registered and compared a cycle
  // later. A ring stamped in the cycle of the read is passed over, because
  // its registered stamp is old.
  logic [$clog2(SCAN_STEPS)-1:0] scan_group_q;
  logic [           STAMP_W-1:0] scan_idle_stamp_q     [SCAN_RINGS];
  logic [           STAMP_W-1:0] scan_wb_stamp_q       [SCAN_RINGS];
  logic                          idle_stamped_q;
  logic [            RING_W-1:0] idle_stamped_ring_q;
  logic                          arm_stamped_q;
  logic [            RING_W-1:0] arm_stamped_ring_q;
  logic                          commit_stamped_q;
  logic [            RING_W-1:0] commit_stamped_ring_q;

  always_ff @(posedge clk) begin
    scan_group_q <= scan_q;
    for (int i = 0; i < SCAN_RINGS; i++) begin
      scan_idle_stamp_q[i] <= idle_stamp_q[{scan_q, SCAN_W'(i)}];
      scan_wb_stamp_q[i]   <= wb_stamp_q[{scan_q, SCAN_W'(i)}];
    end
  end

  always_comb begin
    scan_idle   = '0;
    scan_expire = '0;
    for (int i = 0; i < SCAN_RINGS; i++) begin
      logic [RING_PICK_W-1:0] n;
      logic                   fresh_idle;
      logic                   fresh_wb;
      n = {scan_group_q, SCAN_W'(i)};
      fresh_idle = idle_stamped_q && idle_stamped_ring_q == RING_W'(n);
      fresh_wb = (arm_stamped_q && arm_stamped_ring_q == RING_W'(n))
              || (commit_stamped_q && commit_stamped_ring_q == RING_W'(n));
      scan_idle[n] = (STAMP_W'(scan_now_q[19:4] - scan_idle_stamp_q[i])
                      >= idle_period)
                  && chunk_count_q[n] >= COUNT_W'(2) && read_count_q[n] == '0
                  && !drain_q[n] && !blocked[n] && !fresh_idle;
      scan_expire[n] = wb_armed_q[n] && !fresh_wb
                    && (STAMP_W'(scan_now_q[15:0] - scan_wb_stamp_q[i]) >= STAMP_W'(wb_timer));
    end
  end

  // Stamps written this cycle, for the timer scan
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_stamped_q        <= 1'b0;
      idle_stamped_ring_q   <= '0;
      arm_stamped_q         <= 1'b0;
      arm_stamped_ring_q    <= '0;
      commit_stamped_q      <= 1'b0;
      commit_stamped_ring_q <= '0;
    end else begin
      idle_stamped_q        <= idle_stamp_write;
      idle_stamped_ring_q   <= stage_ring;
      arm_stamped_q         <= done_arm_valid;
      arm_stamped_ring_q    <= done_arm_ring;
      commit_stamped_q      <= commit_stamp_write;
      commit_stamped_ring_q <= stage_ring;
    end
  end

endmodule
