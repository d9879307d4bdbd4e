// =============================================================================
// hep_dma_tx_admit.sv : TX descriptor intake and admission per port
// =============================================================================

module hep_dma_tx_admit
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CONTEXTS     = DMA_TX_CTX,
  parameter  int unsigned INTAKE_DEPTH = 8,
  parameter  int unsigned HOLD_LEVEL   = 3,
  localparam int unsigned CTX_W        = $clog2(CONTEXTS),
  localparam int unsigned FUNC_SPAN    = 1 << FUNC_W
) (
  input logic clk,
  input logic rst_n,

  // Function state, padded to the whole index range
  input logic  [FUNC_SPAN-1:0] func_open,
  input logic  [FUNC_SPAN-1:0] port_view,
  input mrrs_e                 mrrs,

  // Descriptors
  input  logic                    desc_valid,
  input  tx_desc_t                desc,
  output logic                    desc_ready,
  output logic     [NUM_FUNC-1:0] func_hold,
  output logic     [NUM_FUNC-1:0] func_waiting,

  // Frame-buffer chunks of each port
  input  logic      [   CHUNK_COUNT_W-1:0] free_count     [TX_PORTS],
  output logic      [        TX_PORTS-1:0] reserve_valid,
  output logic      [   CHUNK_COUNT_W-1:0] reserve_count,
  output logic      [        TX_PORTS-1:0] take_valid,
  input  logic      [         CHUNK_W-1:0] take_chunk     [TX_PORTS],
  output logic                             map_write_valid,
  output logic      [CTX_W+MAP_WORD_W-1:0] map_write_addr,
  output map_word_t                        map_write_word,
  output logic      [        TX_PORTS-1:0] link_valid,
  output logic      [         CHUNK_W-1:0] link_from,
  output logic      [         CHUNK_W-1:0] link_to,
  output logic                             build_done,
  output logic      [           CTX_W-1:0] build_ctx,

  // Contexts
  input  logic     [CONTEXTS-1:0] ctx_free,
  output logic                    alloc_valid,
  output logic     [   CTX_W-1:0] alloc_ctx,
  output logic                    alloc_port,
  output tx_desc_t                alloc_desc,
  output logic     [ CHUNK_W-1:0] alloc_record,
  output logic     [         9:0] alloc_mrrs,

  // Descriptors refused at the head of a port
  output logic                    reject_valid,
  output logic [      FUNC_W-1:0] reject_func,
  output logic [      RING_W-1:0] reject_ring,
  output logic [RING_INDEX_W-1:0] reject_index,
  output logic                    reject_bad,
  input  logic                    reject_take,

  // Contexts handed over to the frame buffers
  input logic [TX_PORTS-1:0] ctx_end_valid
);

  localparam int unsigned SLOT_W = $clog2(INTAKE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(INTAKE_DEPTH + 1);
  localparam int unsigned CTX_USED_W = $clog2(CONTEXTS + 1);

  // ===========================================================================
  // Intake stage
  // ===========================================================================

  logic                      stage_valid_q;
  intake_t                   stage_q;
  logic                      stage_port_q;
  logic                      stage_push;
  logic    [            9:0] mrrs_bytes;
  logic    [FRAME_LEN_W+2:0] desc_span;
  logic    [   TX_PORTS-1:0] queue_room;

  always_comb begin
    case (mrrs)
      MRRS_128: mrrs_bytes = 10'd128;
      MRRS_256: mrrs_bytes = 10'd256;
      default:  mrrs_bytes = 10'd512;
    endcase
  end

  // Chunks spanned by the buffer, counted from its start rounded down to 64
  assign desc_span = (FRAME_LEN_W + 3)'(desc.buffer[5:0]) + (FRAME_LEN_W + 3)'(desc.length) +
                     (FRAME_LEN_W + 3)'(CHUNK_BYTES - 1);

  assign stage_push = stage_valid_q && queue_room[stage_port_q];
  assign desc_ready = !stage_valid_q || stage_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (desc_ready) begin
      stage_valid_q <= desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_ready && desc_valid) begin
      stage_q.desc   <= desc;
      stage_q.chunks <= CHUNK_COUNT_W'(desc_span >> $clog2(CHUNK_BYTES));
      stage_q.mrrs   <= mrrs_bytes;
      stage_q.bad    <= (desc.length == '0) || (desc.length > 16'(MAX_FRAME_BYTES));
      stage_port_q   <= port_view[desc.func];
    end
  end

  // ===========================================================================
  // Port queues
  // ===========================================================================

  intake_t                    entry_q      [TX_PORTS] [INTAKE_DEPTH];
  logic    [INTAKE_DEPTH-1:0] entry_valid_q[TX_PORTS];
  logic    [      SLOT_W-1:0] head_q       [TX_PORTS];
  logic    [      SLOT_W-1:0] tail_q       [TX_PORTS];
  logic    [     COUNT_W-1:0] count_q      [TX_PORTS];
  logic    [    TX_PORTS-1:0] head_valid;
  intake_t                    head         [TX_PORTS];
  logic    [    TX_PORTS-1:0] pop;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_queue
    logic push_here;

    assign push_here     = stage_push && (stage_port_q == 1'(q));
    assign queue_room[q] = (count_q[q] != COUNT_W'(INTAKE_DEPTH));
    assign head_valid[q] = (count_q[q] != '0);
    assign head[q]       = entry_q[q][head_q[q]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[q]        <= '0;
        tail_q[q]        <= '0;
        count_q[q]       <= '0;
        entry_valid_q[q] <= '0;
      end else begin
        if (push_here) begin
          tail_q[q]                   <= tail_q[q] + 1'b1;
          entry_valid_q[q][tail_q[q]] <= 1'b1;
        end
        if (pop[q]) begin
          head_q[q] <= head_q[q] + 1'b1;
          if (!(push_here && tail_q[q] == head_q[q])) begin
            entry_valid_q[q][head_q[q]] <= 1'b0;
          end
        end
        count_q[q] <= count_q[q] + COUNT_W'(push_here) - COUNT_W'(pop[q]);
      end
    end

    always_ff @(posedge clk) begin
      if (push_here) begin
        entry_q[q][tail_q[q]] <= stage_q;
      end
    end
  end

  // Functions with a descriptor at the intake, for the quiesce acknowledge,
  // and functions whose port queue is nearly full, for the queue manager
  always_comb begin
    logic [TX_PORTS-1:0] full;
    func_waiting = '0;
    if (stage_valid_q && (32'(stage_q.desc.func) < NUM_FUNC)) begin
      func_waiting[stage_q.desc.func] = 1'b1;
    end
    for (int q = 0; q < TX_PORTS; q++) begin
      for (int e = 0; e < INTAKE_DEPTH; e++) begin
        if (entry_valid_q[q][e] && (32'(entry_q[q][e].desc.func) < NUM_FUNC)) begin
          func_waiting[entry_q[q][e].desc.func] = 1'b1;
        end
      end
      full[q] = (32'(count_q[q]) + 32'(stage_valid_q && stage_port_q == 1'(q)) >= HOLD_LEVEL);
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_hold[f] = full[port_view[f]];
    end
  end

  // ===========================================================================
  // Contexts per port
  // ===========================================================================

  // While the other port has a frame waiting for a context, a port may hold at
  // most half of them, so frames stuck on one port never hold what the other
  // port is owed. A head that lacks chunks of its own buffer is bounded by its
  // MAC, so it does not count as waiting.
  logic [CTX_USED_W-1:0] ctx_used_q   [TX_PORTS];
  logic                  free_any;
  logic [     CTX_W-1:0] free_index;
  logic [  TX_PORTS-1:0] eligible;
  logic [  TX_PORTS-1:0] refuse;
  logic [  TX_PORTS-1:0] waiting;
  logic [  TX_PORTS-1:0] chunks_fit;
  logic                  build_busy_q;
  logic                  prefer_q;
  logic                  pick_port;

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_free[c]) begin
        free_any   = 1'b1;
        free_index = CTX_W'(c);
      end
    end
  end

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_budget
    logic grant_here;
    logic ctx_fit;

    assign grant_here = alloc_valid && (pick_port == 1'(q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_used_q[q] <= '0;
      end else begin
        ctx_used_q[q] <= ctx_used_q[q] + CTX_USED_W'(grant_here) - CTX_USED_W'(ctx_end_valid[q]);
      end
    end

    assign chunks_fit[q] = (head[q].chunks <= free_count[q]);
    assign ctx_fit       = free_any && (!waiting[1-q] || 32'(ctx_used_q[q]) < CONTEXTS / TX_PORTS);

    assign refuse[q]     = head_valid[q] && (head[q].bad || !func_open[head[q].desc.func]);
    assign waiting[q]    = head_valid[q] && !refuse[q] && chunks_fit[q];
    assign eligible[q]   = waiting[q] && ctx_fit;
  end

  // ===========================================================================
  // Admission and chunk taking
  // ===========================================================================

  // One frame at a time takes its chunks, the first in the cycle it is
  // admitted and one more in each cycle after. Its context starts its pins
  // and reads only once it holds them all.
  logic [     TX_PORTS-1:0] build_port_hit;
  logic                     build_port_q;
  logic [        CTX_W-1:0] build_ctx_q;
  logic [ SPAN_CHUNK_W-1:0] build_index_q;
  logic [CHUNK_COUNT_W-1:0] build_left_q;
  logic [      CHUNK_W-1:0] build_prev_q;
  logic                     build_done_q;
  logic [        CTX_W-1:0] build_done_ctx_q;
  logic                     build_step;

  assign pick_port    = (eligible[prefer_q]) ? prefer_q : !prefer_q;
  assign alloc_valid  = !build_busy_q && (eligible != '0);
  assign alloc_ctx    = free_index;
  assign alloc_port   = pick_port;
  assign alloc_desc   = head[pick_port].desc;
  assign alloc_mrrs   = head[pick_port].mrrs;
  assign alloc_record = take_chunk[pick_port];
  assign build_step   = build_busy_q;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_take
    assign build_port_hit[q] = (build_port_q == 1'(q));
    assign reserve_valid[q]  = alloc_valid && (pick_port == 1'(q));
    assign take_valid[q]     = reserve_valid[q] || (build_step && build_port_hit[q]);
    assign link_valid[q]     = build_step && build_port_hit[q];
  end

  assign reserve_count = head[pick_port].chunks;
  // Chunk numbers gather in a word of the map, written when full or when the
  // frame has taken its last chunk
  map_word_t                    map_word_q;
  logic      [       CTX_W-1:0] map_ctx;
  logic      [SPAN_CHUNK_W-1:0] map_index;
  logic      [     CHUNK_W-1:0] map_chunk;
  logic                         map_last;

  assign map_ctx = build_step ? build_ctx_q : free_index;
  assign map_index = build_step ? build_index_q : '0;
  assign map_chunk = build_step ? take_chunk[build_port_q] : take_chunk[pick_port];
  assign map_last  = build_step ? (build_left_q == CHUNK_COUNT_W'(1)) :
                                  (head[pick_port].chunks == CHUNK_COUNT_W'(1));

  always_comb begin
    map_write_word                 = map_word_q;
    map_write_word[map_index[2:0]] = map_chunk;
  end

  assign map_write_valid = (alloc_valid || build_step) && ((map_index[2:0] == 3'd7) || map_last);
  assign map_write_addr  = {map_ctx, map_index[SPAN_CHUNK_W-1:SPAN_CHUNK_W-MAP_WORD_W]};

  always_ff @(posedge clk) begin
    if (alloc_valid || build_step) begin
      map_word_q <= map_write_word;
    end
  end
  assign link_from  = build_prev_q;
  assign link_to    = take_chunk[build_port_q];
  assign build_done = build_done_q;
  assign build_ctx  = build_done_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_busy_q <= 1'b0;
      build_done_q <= 1'b0;
      prefer_q     <= 1'b0;
      build_left_q <= '0;
    end else begin
      build_done_q <= 1'b0;
      if (alloc_valid) begin
        prefer_q     <= !pick_port;
        build_left_q <= head[pick_port].chunks - 1'b1;
        build_busy_q <= (head[pick_port].chunks != CHUNK_COUNT_W'(1));
        build_done_q <= (head[pick_port].chunks == CHUNK_COUNT_W'(1));
      end else if (build_step) begin
        build_left_q <= build_left_q - 1'b1;
        if (build_left_q == CHUNK_COUNT_W'(1)) begin
          build_busy_q <= 1'b0;
          build_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      build_port_q     <= pick_port;
      build_ctx_q      <= free_index;
      build_index_q    <= SPAN_CHUNK_W'(1);
      build_prev_q     <= take_chunk[pick_port];
      build_done_ctx_q <= free_index;
    end else if (build_step) begin
      build_index_q <= build_index_q + 1'b1;
      build_prev_q  <= take_chunk[build_port_q];
    end
  end

  // ===========================================================================
  // Refused descriptors
  // ===========================================================================

  logic                reject_port;
  logic                reject_prefer_q;
  logic [TX_PORTS-1:0] reject_ok;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_reject
    assign reject_ok[q] = refuse[q];
  end

  assign reject_port  = reject_ok[reject_prefer_q] ? reject_prefer_q : !reject_prefer_q;
  assign reject_valid = (reject_ok != '0);
  assign reject_func  = head[reject_port].desc.func;
  assign reject_ring  = head[reject_port].desc.ring;
  assign reject_index = head[reject_port].desc.index;
  assign reject_bad   = head[reject_port].bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_prefer_q <= 1'b0;
    end else if (reject_valid && reject_take) begin
      reject_prefer_q <= !reject_port;
    end
  end

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_pop
    assign pop[q] = (alloc_valid && pick_port == 1'(q)) ||
                    (reject_valid && reject_take && reject_port == 1'(q));
  end

endmodule
