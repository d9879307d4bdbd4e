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

  // Completion-buffer reservation
  output logic                reserve_valid,
  output logic [CPL_LINE_W:0] reserve_lines,
  input  logic                reserve_ready,

  // Contexts
  input  logic     [CONTEXTS-1:0] ctx_free,
  output logic                    alloc_valid,
  output logic     [   CTX_W-1:0] alloc_ctx,
  output logic                    alloc_port,
  output tx_desc_t                alloc_desc,
  output logic     [CPL_LINE_W:0] alloc_lines,
  output logic     [         9:0] alloc_mrrs,

  // Descriptors refused at the head of a port
  output logic                    reject_valid,
  output logic [      FUNC_W-1:0] reject_func,
  output logic [      RING_W-1:0] reject_ring,
  output logic [RING_INDEX_W-1:0] reject_index,
  output logic                    reject_bad,
  input  logic                    reject_take,

  // Budget returns
  input logic                    tag_return_valid,
  input logic                    tag_return_port,
  input logic [READ_LINES_W-1:0] tag_return_lines,
  input logic                    unreserve_valid,
  input logic                    unreserve_port,
  input logic [    CPL_LINE_W:0] unreserve_lines,
  input logic                    end_valid,
  input logic [       CTX_W-1:0] end_ctx,
  input logic                    end_port,
  input logic [             6:0] end_tags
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
  logic    [FRAME_LEN_W+1:0] desc_span;
  logic    [           17:0] read_span;
  logic    [   TX_PORTS-1:0] queue_room;

  always_comb begin
    case (mrrs)
      MRRS_128: mrrs_bytes = 10'd128;
      MRRS_256: mrrs_bytes = 10'd256;
      default:  mrrs_bytes = 10'd512;
    endcase
  end

  // Lines spanned by the buffer, counted from its start rounded down to 64
  assign desc_span = (FRAME_LEN_W + 2)'(desc.buffer[5:0]) +
                     (FRAME_LEN_W + 2)'(desc.length) + (FRAME_LEN_W + 2)'(63);

  // Reads of the frame, one per MRRS-aligned block that the buffer touches
  assign read_span = 18'(desc.buffer[8:0] & 9'(mrrs_bytes - 10'd1)) + 18'(desc.length) +
                     18'(mrrs_bytes - 10'd1);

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
      stage_q.desc  <= desc;
      stage_q.lines <= (CPL_LINE_W + 1)'(desc_span >> 6);
      stage_q.mrrs  <= mrrs_bytes;
      stage_q.bad   <= (desc.length == '0) || (desc.length > 16'(MAX_FRAME_BYTES));
      case (mrrs)
        MRRS_128: stage_q.reads <= READS_W'(read_span >> 7);
        MRRS_256: stage_q.reads <= READS_W'(read_span >> 8);
        default:  stage_q.reads <= READS_W'(read_span >> 9);
      endcase
      stage_port_q <= port_view[desc.func];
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
  // Budgets per port
  // ===========================================================================

  // While the other port has a frame waiting, a port may hold at most half of
  // the contexts, the TX lines and the TX tags, so frames stuck on one port
  // never hold what the other port is owed. A port alone may use all of them.
  logic [  CTX_USED_W-1:0] ctx_used_q  [TX_PORTS];
  logic [LINES_USED_W-1:0] lines_used_q[TX_PORTS];
  logic [ TAGS_USED_W-1:0] tags_used_q [TX_PORTS];
  logic [LINES_USED_W-1:0] lines_total;
  logic [ TAGS_USED_W-1:0] tags_total;
  logic [     READS_W-1:0] ctx_reads_q [CONTEXTS];
  logic [     READS_W-1:0] end_unused;
  logic                    free_any;
  logic [       CTX_W-1:0] free_index;
  logic [    TX_PORTS-1:0] eligible;
  logic [    TX_PORTS-1:0] refuse;
  logic [    TX_PORTS-1:0] waiting;
  logic                    busy_q;
  logic                    port_q;

  assign lines_total = lines_used_q[0] + lines_used_q[1];
  assign tags_total  = tags_used_q[0] + tags_used_q[1];
  assign end_unused  = ctx_reads_q[end_ctx] - READS_W'(end_tags);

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
    logic                    grant_here;
    logic                    shared;
    logic [LINES_USED_W-1:0] lines_down;
    logic [ TAGS_USED_W-1:0] tags_down;
    logic                    ctx_fit;
    logic                    lines_fit;
    logic                    tags_fit;

    assign grant_here = alloc_valid && (port_q == 1'(q));
    assign shared = waiting[1-q];
    assign lines_down = ((tag_return_valid && tag_return_port == 1'(q)) ?
                         LINES_USED_W'(tag_return_lines) : '0) +
                        ((unreserve_valid && unreserve_port == 1'(q)) ?
                         LINES_USED_W'(unreserve_lines) : '0);
    assign tags_down  = TAGS_USED_W'(tag_return_valid && tag_return_port == 1'(q)) +
                        ((end_valid && end_port == 1'(q)) ? TAGS_USED_W'(end_unused) : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_used_q[q]   <= '0;
        lines_used_q[q] <= '0;
        tags_used_q[q]  <= '0;
      end else begin
        ctx_used_q[q]   <= ctx_used_q[q] + CTX_USED_W'(grant_here) -
                           CTX_USED_W'(end_valid && end_port == 1'(q));
        lines_used_q[q] <= lines_used_q[q] - lines_down +
                           (grant_here ? LINES_USED_W'(alloc_lines) : '0);
        tags_used_q[q]  <= tags_used_q[q] - tags_down +
                           (grant_here ? TAGS_USED_W'(head[port_q].reads) : '0);
      end
    end

    // A frame of more reads than half the tags, possible only at an MRRS of
    // 128 bytes, is admitted when its port holds no tag.
    assign ctx_fit = free_any && (!shared || 32'(ctx_used_q[q]) < PORT_CTX);
    assign lines_fit = (32'(lines_total) + 32'(head[q].lines) <= CPL_TX_LINES) &&
                       (!shared || 32'(lines_used_q[q]) + 32'(head[q].lines) <= PORT_LINES);
    assign tags_fit  = (32'(tags_total) + 32'(head[q].reads) <= CPL_TX_TAGS) &&
                       (!shared || tags_used_q[q] == '0 ||
                        32'(tags_used_q[q]) + 32'(head[q].reads) <= PORT_TAGS);

    assign refuse[q] = head_valid[q] && (head[q].bad || !func_open[head[q].desc.func]);
    assign waiting[q] = head_valid[q] && !refuse[q];
    assign eligible[q] = waiting[q] && ctx_fit && lines_fit && tags_fit;
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      ctx_reads_q[alloc_ctx] <= head[port_q].reads;
    end
  end

  // ===========================================================================
  // Reservation
  // ===========================================================================

  // One port at a time asks the tracker, holding its request until granted.
  // The head keeps its place while it waits, and its context stays free
  // because only this port allocates from its half.
  logic prefer_q;
  logic pick_port;

  assign pick_port     = (eligible[prefer_q]) ? prefer_q : !prefer_q;
  assign reserve_valid = busy_q;
  assign reserve_lines = head[port_q].lines;
  assign alloc_valid   = busy_q && reserve_ready;
  assign alloc_ctx     = free_index;
  assign alloc_port    = port_q;
  assign alloc_desc    = head[port_q].desc;
  assign alloc_lines   = head[port_q].lines;
  assign alloc_mrrs    = head[port_q].mrrs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      port_q   <= 1'b0;
      prefer_q <= 1'b0;
    end else if (!busy_q) begin
      if (eligible != '0) begin
        busy_q   <= 1'b1;
        port_q   <= pick_port;
        prefer_q <= !pick_port;
      end
    end else if (reserve_ready) begin
      busy_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Refused descriptors
  // ===========================================================================

  logic                reject_port;
  logic                reject_prefer_q;
  logic [TX_PORTS-1:0] reject_ok;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_reject
    assign reject_ok[q] = refuse[q] && !(busy_q && port_q == 1'(q));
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
    assign pop[q] = (alloc_valid && port_q == 1'(q)) ||
                    (reject_valid && reject_take && reject_port == 1'(q));
  end

endmodule
