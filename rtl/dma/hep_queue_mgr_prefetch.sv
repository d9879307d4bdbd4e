// =============================================================================
// hep_queue_mgr_prefetch.sv : translation prefetch of buffer pages
// =============================================================================

module hep_queue_mgr_prefetch
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               clear_all,
  input  logic            [    NUM_FUNC-1:0] quiesce_req,
  input  logic                               tx_valid,
  input  logic            [      FUNC_W-1:0] tx_func,
  input  logic            [      IOVA_W-1:0] tx_buffer,
  input  logic            [            15:0] tx_length,
  input  logic                               fill_valid,
  input  logic                               fill_prefetch,
  input  logic            [      FUNC_W-1:0] fill_func,
  input  logic            [  DESC_BATCH-1:0] fill_lanes,
  input  logic            [DESC_ENTRY_W-1:0] fill_entry    [DESC_BATCH],
  input  logic                               line_rd_q1,
  input  logic                               line_rd_q2,
  input  logic                               line_rd_q3,
  output logic                               prefetch_room,
  output logic                               prefetch_valid,
  output xlate_prefetch_t                    prefetch,
  input  logic                               prefetch_take
);

  localparam int DEPTH = 16;
  localparam int DEPTH_W = $clog2(DEPTH);
  localparam int LINE_DESCS = 4;
  localparam int LANES = DESC_BATCH + 1;
  localparam int TX_LANE = DESC_BATCH;
  localparam int PAGE_W = IOVA_W - PAGE_SHIFT;

  // A buffer is prefetched up to the longest frame, which spans at most
  // four 4 KB pages
  localparam logic [15:0] SPAN_MAX = 16'(MAX_FRAME_BYTES);

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [IOVA_W-1:0] iova;
    logic [1:0]        last_page;
  } buffer_t;

  // ===========================================================================
  // Buffers of the returning line and of TX hand-outs
  // ===========================================================================
  // One entry per descriptor of an RX ring of a VF as its line returns, and
  // one per TX descriptor of a VF as it is handed to TX DMA. A line is read
  // only when the queue has room for its four descriptors, those in flight
  // and one TX descriptor, so a TX descriptor finds room unless earlier TX
  // descriptors took it. One that finds no room is not prefetched.

  buffer_t               queue_q          [DEPTH];
  logic    [DEPTH_W-1:0] head_q;
  logic    [DEPTH_W-1:0] tail_q;
  logic    [  DEPTH_W:0] count_q;
  logic    [  DEPTH_W:0] pushes;
  logic    [DEPTH_W+1:0] inflight;
  logic                  room;
  logic                  tx_room;
  buffer_t               incoming         [LANES];
  logic    [  LANES-1:0] incoming_valid;
  buffer_t               incoming_q       [LANES];
  logic    [  LANES-1:0] incoming_valid_q;
  logic                  pop;
  logic                  drop;
  logic [DESC_BATCH-1:0] line_valid_q;

  // Up to five lines can be in flight, so the sums take one more bit than
  // the count
  assign inflight = (DEPTH_W + 2)'(line_rd_q1 ? LINE_DESCS : 0)
                  + (DEPTH_W + 2)'(line_rd_q2 ? LINE_DESCS : 0)
                  + (DEPTH_W + 2)'(line_rd_q3 ? LINE_DESCS : 0)
                  + (DEPTH_W + 2)'(line_valid_q != '0 ? LINE_DESCS : 0)
                  + (DEPTH_W + 2)'(incoming_valid_q[DESC_BATCH-1:0] != '0 ? LINE_DESCS : 0)
                  + (DEPTH_W + 2)'(incoming_valid_q[TX_LANE]);
  assign room = (DEPTH_W + 2)'(count_q) + inflight <= (DEPTH_W + 2)'(DEPTH - LINE_DESCS - 1);
  assign tx_room = (DEPTH_W + 2)'(count_q) + inflight <= (DEPTH_W + 2)'(DEPTH - 1);
  assign prefetch_room = !fill_prefetch || room;

  // The page count needs only the low page bits because a span covers at
  // most four pages
  function automatic buffer_t buffer_of(logic [FUNC_W-1:0] func, logic [IOVA_W-1:0] first,
                                        logic [15:0] length);
    logic [15:0] span;
    logic [ 1:0] last_page_low;
    span = length > SPAN_MAX ? SPAN_MAX : length;
    last_page_low = 2'((first[PAGE_SHIFT+1:0] + (PAGE_SHIFT + 2)'(span)
                        - (PAGE_SHIFT + 2)'(span != '0)) >> PAGE_SHIFT);
    buffer_of.func = func;
    buffer_of.iova = first;
    buffer_of.last_page = last_page_low - first[PAGE_SHIFT+:2];
  endfunction

  // The returning line is registered before its buffers are formed, because
  // the line data arrive late in the cycle. Its fields are taken in every
  // cycle and read only under line_valid_q, so that the completion's valid
  // does not become their load enable.
  logic [      FUNC_W-1:0] line_func_q;
  logic [DESC_ENTRY_W-1:0] line_entry_q[DESC_BATCH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else if (clear_all) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= (fill_valid && fill_prefetch) ? fill_lanes : '0;
    end
  end

  always_ff @(posedge clk) begin
    line_func_q  <= fill_func;
    line_entry_q <= fill_entry;
  end

  always_comb begin
    for (int lane = 0; lane < DESC_BATCH; lane++) begin
      incoming[lane] =
        buffer_of(line_func_q, line_entry_q[lane][DESC_ENTRY_W-1:16], line_entry_q[lane][15:0]);
      incoming_valid[lane] = line_valid_q[lane];
    end
    incoming[TX_LANE]       = buffer_of(tx_func, tx_buffer, tx_length);
    incoming_valid[TX_LANE] = tx_valid && tx_func != FUNC_W'(PF_FUNC) && tx_room;
  end

  // Buffers of a line are queued the cycle after it returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incoming_valid_q <= '0;
    end else if (clear_all) begin
      incoming_valid_q <= '0;
    end else begin
      incoming_valid_q <= incoming_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (incoming_valid[lane]) incoming_q[lane] <= incoming[lane];
    end
  end

  always_comb begin
    pushes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      pushes = pushes + (DEPTH_W + 1)'(incoming_valid_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (clear_all) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      tail_q  <= tail_q + DEPTH_W'(pushes);
      count_q <= count_q + pushes - (DEPTH_W + 1)'(pop);
      if (pop) head_q <= head_q + 1'b1;
    end
  end

  // Each lane's place is the tail plus the valid lanes below it, counted in
  // parallel rather than by a running sum across the lanes
  logic [DEPTH_W-1:0] lane_position[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_position[lane] = tail_q +
        DEPTH_W'($countones(incoming_valid_q & LANES'((1 << lane) - 1)));
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (incoming_valid_q[lane]) queue_q[lane_position[lane]] <= incoming_q[lane];
    end
  end

  // ===========================================================================
  // Page requests
  // ===========================================================================
  // The head buffer sends one request per page, the first at the buffer
  // address and the others at their page starts. Buffers of a function in
  // quiesce are dropped instead of sent.

  buffer_t                 head;
  logic    [          1:0] page_q;
  logic    [   PAGE_W-1:0] page_number;
  logic    [2**FUNC_W-1:0] quiesce_padded;

  assign quiesce_padded = (2 ** FUNC_W)'(quiesce_req);
  assign head           = queue_q[head_q];
  assign page_number    = head.iova[IOVA_W-1:PAGE_SHIFT] + PAGE_W'(page_q);

  assign prefetch.func  = head.func;
  assign prefetch.iova  = page_q == '0 ? head.iova : {page_number, {PAGE_SHIFT{1'b0}}};
  assign drop           = count_q != '0 && quiesce_padded[head.func];
  assign prefetch_valid = count_q != '0 && !quiesce_padded[head.func];
  assign pop            = drop || (prefetch_valid && prefetch_take && page_q == head.last_page);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_q <= '0;
    end else if (clear_all || pop) begin
      page_q <= '0;
    end else if (prefetch_valid && prefetch_take) begin
      page_q <= page_q + 1'b1;
    end
  end

endmodule
