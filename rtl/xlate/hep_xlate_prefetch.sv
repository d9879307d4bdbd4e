// =============================================================================
// hep_xlate_prefetch.sv : prefetches waiting for a free walker
// =============================================================================

module hep_xlate_prefetch
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  int DEPTH    = XL_PREFETCH_DEPTH,
  parameter  int WALKERS  = XL_WALKERS,
  localparam int WALKER_W = $clog2(WALKERS)
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  func_ctrl_t                              cfg_func_ctrl,
  input  logic                                    waiters_prefetch_push,
  input  logic       [  FUNC_W-1:0]               waiters_prefetch_func,
  input  logic       [XL_VPN_W-1:0]               waiters_prefetch_vpn,
  input  logic                                    waiters_prefetch_hold,
  input  logic       [NUM_FUNC-1:0]               waiters_prefetch_capped,
  output logic                                    prefetch_waiters_full,
  output logic                                    prefetch_waiters_busy,
  input  logic       [ WALKERS-1:0]               walk_prefetch_merge_ok,
  input  logic       [ WALKERS-1:0]               walk_prefetch_idle,
  input  logic       [ WALKERS-1:0][  FUNC_W-1:0] walk_prefetch_func,
  input  logic       [ WALKERS-1:0][XL_VPN_W-1:0] walk_prefetch_vpn,
  output logic                                    prefetch_walk_start,
  output logic       [WALKER_W-1:0]               prefetch_walk_start_id,
  output logic       [  FUNC_W-1:0]               prefetch_walk_func,
  output logic       [XL_VPN_W-1:0]               prefetch_walk_vpn
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic [NUM_FUNC-1:0] func_blocked;
  logic [NUM_FUNC-1:0] func_closed;
  logic [NUM_FUNC-1:0] func_blocked_q;
  logic [NUM_FUNC-1:0] func_starts;

  assign func_blocked = cfg_func_ctrl.quiesce_req | cfg_func_ctrl.reset_req;
  assign func_closed  = func_blocked | ~cfg_func_ctrl.enable | ~cfg_func_ctrl.bus_master;
  assign func_starts  = func_blocked & ~func_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_blocked_q <= '0;
    end else begin
      func_blocked_q <= func_blocked;
    end
  end

  // ===========================================================================
  // Ring of queued pages
  // ===========================================================================

  logic [  FUNC_W-1:0] entry_func_q   [DEPTH];
  logic [XL_VPN_W-1:0] entry_vpn_q    [DEPTH];
  logic [   DEPTH-1:0] entry_dead_q;
  logic [   PTR_W-1:0] write_ptr_q;
  logic [   PTR_W-1:0] read_ptr_q;
  logic [   CNT_W-1:0] stored_q;
  logic [   CNT_W-1:0] occupancy;

  logic                head_valid_q;
  logic                head_dead_q;
  logic [  FUNC_W-1:0] head_func_q;
  logic [XL_VPN_W-1:0] head_vpn_q;
  logic                head_leave;
  logic                head_load;

  logic [   PTR_W-1:0] write_ptr_next;

  assign head_load = (stored_q != '0) && !head_valid_q;

  always_comb begin
    write_ptr_next = write_ptr_q;
    if (waiters_prefetch_push) begin
      write_ptr_next = (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
    end
  end

  // Occupancy counts the head too, so the queue holds DEPTH prefetches
  assign occupancy             = stored_q + CNT_W'(head_valid_q);
  assign prefetch_waiters_full = occupancy == CNT_W'(DEPTH);
  assign prefetch_waiters_busy = occupancy != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
    end else begin
      if (waiters_prefetch_push) begin
        write_ptr_q <= write_ptr_next;
      end
      if (head_load) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CNT_W'(waiters_prefetch_push) - CNT_W'(head_load);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (waiters_prefetch_push && (write_ptr_q == PTR_W'(i))) begin
        entry_func_q[i] <= waiters_prefetch_func;
        entry_vpn_q[i]  <= waiters_prefetch_vpn;
      end
    end
  end

  // The start of a function's quiesce or reset marks its queued prefetches
  // dead, and the head drops them. A function is never pushed while it is
  // blocked, so a prefetch pushed in the cycle of the mark is of another
  // function. Each entry indexes the flags, which keeps the mark a mux tree.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_dead_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (waiters_prefetch_push && (write_ptr_q == PTR_W'(i))) begin
          entry_dead_q[i] <= 1'b0;
        end else if (flag_of(func_starts, entry_func_q[i])) begin
          entry_dead_q[i] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Head: join a running walk or start a free walker
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_dead_q  <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
      head_dead_q  <= entry_dead_q[read_ptr_q] || flag_of(func_starts, entry_func_q[read_ptr_q]);
    end else begin
      if (head_leave) begin
        head_valid_q <= 1'b0;
      end
      if (flag_of(func_starts, head_func_q)) begin
        head_dead_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_func_q <= entry_func_q[read_ptr_q];
      head_vpn_q  <= entry_vpn_q[read_ptr_q];
    end
  end

  logic                head_closed;
  logic                head_capped;
  logic                head_merge;
  logic                head_idle;
  logic [WALKER_W-1:0] head_idle_id;

  assign head_closed = head_dead_q || flag_of(func_closed, head_func_q);
  assign head_capped = flag_of(waiters_prefetch_capped, head_func_q);

  always_comb begin
    head_merge   = 1'b0;
    head_idle    = 1'b0;
    head_idle_id = '0;
    for (int w = WALKERS - 1; w >= 0; w--) begin
      if (walk_prefetch_merge_ok[w] && (walk_prefetch_func[w] == head_func_q) &&
          (walk_prefetch_vpn[w] == head_vpn_q)) begin
        head_merge = 1'b1;
      end
      if (walk_prefetch_idle[w]) begin
        head_idle    = 1'b1;
        head_idle_id = WALKER_W'(w);
      end
    end
  end

  // Pinning lookups that wait for a walker go first. A prefetch whose
  // function is at its walker cap is dropped, so that it holds no other
  // function's prefetches behind it.
  assign prefetch_walk_start = head_valid_q && !head_closed && !head_merge && !head_capped &&
      head_idle && !waiters_prefetch_hold;
  assign head_leave = head_valid_q && (head_closed || head_merge || head_capped ||
      prefetch_walk_start);

  assign prefetch_walk_start_id = head_idle_id;
  assign prefetch_walk_func = head_func_q;
  assign prefetch_walk_vpn = head_vpn_q;

endmodule
