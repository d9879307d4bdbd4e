// =============================================================================
// hep_queue_mgr_regs.sv : register decode, queue map and timers
// =============================================================================

module hep_queue_mgr_regs
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int PAIRS = NUM_QUEUE_PAIRS
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         clear_all,
  input  reg_req_t                     mmio_reg_req,
  input  logic                         mmio_reg_req_valid,
  output logic                         reg_op_valid,
  output reg_op_t                      reg_op,
  input  logic                         qmap_write_valid,
  input  logic     [      QUEUE_W-1:0] qmap_write_pair,
  input  qmap_t                        qmap_write_value,
  input  logic                         wb_timer_write_valid,
  input  logic     [   WB_TIMER_W-1:0] wb_timer_write_value,
  input  logic                         idle_timer_write_valid,
  input  logic     [ IDLE_TIMER_W-1:0] idle_timer_write_value,
  output qmap_t                        qmap                  [PAIRS],
  output logic     [   WB_TIMER_W-1:0] wb_timer,
  output logic     [ IDLE_TIMER_W-1:0] idle_timer,
  input  logic     [       FUNC_W-1:0] lookup_func,
  input  logic     [LOCAL_QUEUE_W-1:0] lookup_queue,
  output logic     [      QUEUE_W-1:0] lookup_pair,
  output logic                         lookup_hit
);

  localparam int MAP_ENTRIES = NUM_FUNC * LOCAL_QUEUES;
  localparam int MAP_W = $clog2(MAP_ENTRIES);
  localparam int PAIR_W = $clog2(PAIRS);

  // ===========================================================================
  // Queue map and its reverse map
  // ===========================================================================

  qmap_t               qmap_q   [      PAIRS];
  logic  [QUEUE_W-1:0] reverse_q[MAP_ENTRIES];

  function automatic logic [MAP_W-1:0] map_index(logic [FUNC_W-1:0] func,
                                                 logic [LOCAL_QUEUE_W-1:0] local_queue);
    return MAP_W'({func, local_queue});
  endfunction

  // A reverse entry may be stale after a remap, so every use confirms it
  // against the queue map. With fewer pairs than a pair number can name, the
  // high bits of a pair number are ignored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < PAIRS; q++) qmap_q[q] <= '0;
    end else if (clear_all) begin
      for (int q = 0; q < PAIRS; q++) qmap_q[q] <= '0;
    end else if (qmap_write_valid) begin
      qmap_q[PAIR_W'(qmap_write_pair)] <= qmap_write_value;
    end
  end

  // The reverse map is cleared from a register in the first cycle after
  // reset rather than by the reset itself, which keeps its flops off the
  // reset tree and its recovery check.
  logic reverse_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reverse_clear_q <= 1'b1;
    else reverse_clear_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (reverse_clear_q || clear_all) begin
      for (int e = 0; e < MAP_ENTRIES; e++) reverse_q[e] <= '0;
    end else if (qmap_write_valid && qmap_write_value.valid
                 && 32'(map_index(qmap_write_value.func, qmap_write_value.local_queue))
                    < MAP_ENTRIES) begin
      reverse_q[map_index(qmap_write_value.func, qmap_write_value.local_queue)] <=
        QUEUE_W'(PAIR_W'(qmap_write_pair));
    end
  end

  assign qmap = qmap_q;

  // Lookup for descriptor requests
  logic [QUEUE_W-1:0] lookup_candidate;

  always_comb begin
    lookup_candidate = '0;
    if (32'(map_index(lookup_func, lookup_queue)) < MAP_ENTRIES) begin
      lookup_candidate = reverse_q[map_index(lookup_func, lookup_queue)];
    end
  end

  assign lookup_pair = lookup_candidate;
  assign lookup_hit  = qmap_q[PAIR_W'(lookup_candidate)].valid
                    && qmap_q[PAIR_W'(lookup_candidate)].func == lookup_func
                    && qmap_q[PAIR_W'(lookup_candidate)].local_queue == lookup_queue;

  // ===========================================================================
  // Timers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_timer   <= WB_TIMER_W'(WB_TIMER_RESET);
      idle_timer <= IDLE_TIMER_W'(IDLE_TIMER_RESET);
    end else if (clear_all) begin
      wb_timer   <= WB_TIMER_W'(WB_TIMER_RESET);
      idle_timer <= IDLE_TIMER_W'(IDLE_TIMER_RESET);
    end else begin
      if (wb_timer_write_valid) wb_timer <= wb_timer_write_value;
      if (idle_timer_write_valid) idle_timer <= idle_timer_write_value;
    end
  end

  // ===========================================================================
  // Decode, stage 1: request register
  // ===========================================================================

  // The request is registered without an enable and decoded in the next
  // stage, so that the port reaches the register alone
  logic     decode_valid_q;
  reg_req_t decode_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= mmio_reg_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    decode_req_q <= mmio_reg_req;
  end

  // ===========================================================================
  // Decode, stage 2: reverse lookup and operation
  // ===========================================================================

  logic                     decode_vf_queue;
  logic [LOCAL_QUEUE_W-1:0] decode_local;
  logic [      QUEUE_W-1:0] decode_candidate;
  logic [      QUEUE_W-1:0] decode_pair;

  assign decode_vf_queue = decode_req_q.vf_bar
                        && decode_req_q.offset[19:13] == '0
                        && decode_req_q.offset[12:0] >= VF_QUEUE_BASE
                        && decode_req_q.offset[12:0] < VF_QUEUE_END;
  assign decode_local = decode_req_q.offset[8:6];

  always_comb begin
    decode_candidate = '0;
    if (32'(map_index(decode_req_q.func, decode_local)) < MAP_ENTRIES) begin
      decode_candidate = reverse_q[map_index(decode_req_q.func, decode_local)];
    end
  end

  assign decode_pair = decode_vf_queue ? decode_candidate : decode_req_q.offset[12:6];

  reg_op_t next_op;
  logic    vf_owned;
  logic    pf_access;

  assign pf_access = !decode_req_q.vf_bar && decode_req_q.func == FUNC_W'(PF_FUNC);
  assign vf_owned  = qmap_q[PAIR_W'(decode_pair)].valid
                  && qmap_q[PAIR_W'(decode_pair)].func == decode_req_q.func
                  && qmap_q[PAIR_W'(decode_pair)].local_queue == decode_local;

  always_comb begin
    next_op           = '0;
    next_op.write     = decode_req_q.write;
    next_op.kind      = REG_ZERO;
    next_op.pair      = decode_pair;
    next_op.field     = decode_req_q.offset[5:3];
    next_op.dw_enable = {|decode_req_q.byte_enable[7:4], |decode_req_q.byte_enable[3:0]};
    next_op.wdata     = decode_req_q.wdata;
    if (decode_vf_queue) begin
      if (vf_owned) next_op.kind = REG_RING;
    end else if (pf_access) begin
      if (decode_req_q.offset >= PF_QMGR_BASE && decode_req_q.offset < QM_RING_END) begin
        next_op.kind = REG_RING;
      end else if (decode_req_q.offset >= PF_QMAP_BASE && decode_req_q.offset < QM_QMAP_END) begin
        next_op.kind = REG_QMAP;
        next_op.pair = decode_req_q.offset[9:3];
      end else if (decode_req_q.offset[19:3] == QM_WB_TIMER_OFF[19:3]) begin
        next_op.kind = REG_WBT;
      end else if (decode_req_q.offset[19:3] == QM_IDLE_TIMER_OFF[19:3]) begin
        next_op.kind = REG_IDLET;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_op_valid <= 1'b0;
    end else begin
      reg_op_valid <= decode_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid_q) reg_op <= next_op;
  end

endmodule
