// =============================================================================
// hep_dma_tx_admit.sv : TX descriptor intake and admission per port
// =============================================================================

module hep_dma_tx_admit
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CONTEXTS     = DMA_TX_CTX,
  parameter  int unsigned RINGS        = 1 << RING_W,
  parameter  int unsigned INTAKE_DEPTH = 8,
  parameter  int unsigned HOLD_LEVEL   = 3,
  parameter  int unsigned PARK_DEPTH   = 16,
  parameter  int unsigned PARK_HOLD    = 11,
  localparam int unsigned CTX_W        = $clog2(CONTEXTS),
  localparam int unsigned RING_SLOT_W  = $clog2(RINGS),
  localparam int unsigned FUNC_SPAN    = 1 << FUNC_W
) (
  input logic clk,
  input logic rst_n,

  // Function state, padded to the whole index range
  input logic  [FUNC_SPAN-1:0] func_open,
  input logic  [FUNC_SPAN-1:0] func_quiesce,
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

  // Chunks behind the first frame of the rings of each port's two heads
  output logic [1:0][       RING_W-1:0] query_ring [TX_PORTS],
  input  logic [1:0][CHUNK_COUNT_W-1:0] query_held [TX_PORTS],
  input  logic [1:0]                    query_whole[TX_PORTS],
  input  logic [1:0]                    query_few  [TX_PORTS],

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
  localparam int unsigned PARK_SLOT_W = $clog2(PARK_DEPTH);
  localparam int unsigned PARK_COUNT_W = $clog2(PARK_DEPTH + 1);
  localparam int unsigned CTX_USED_W = $clog2(CONTEXTS + 1);

  // ===========================================================================
  // Intake stage
  // ===========================================================================

  logic                      stage_valid_q;
  tx_desc_t                  stage_desc_q;
  logic    [            9:0] stage_mrrs_q;
  logic                      stage_port_q;
  intake_t                   stage_entry;
  logic                      stage_push;
  logic    [            9:0] mrrs_bytes;
  logic    [FRAME_LEN_W+2:0] stage_span;
  logic    [   TX_PORTS-1:0] queue_room;

  always_comb begin
    case (mrrs)
      MRRS_128: mrrs_bytes = 10'd128;
      MRRS_256: mrrs_bytes = 10'd256;
      default:  mrrs_bytes = 10'd512;
    endcase
  end

  // A descriptor of a quiescing function that waits in the stage leaves it
  // as refused, so it never waits for room in a port queue that its MAC
  // holds off. The stop flag is registered for the descriptor held, and the
  // stage takes no new descriptor in the cycle of the refusal, which keeps
  // the ready to the queue manager off the refusal path.
  logic stage_stop_q;
  logic stage_stop;
  logic stage_reject;

  assign stage_stop = stage_valid_q && stage_stop_q;
  assign stage_push = stage_valid_q && !stage_stop && queue_room[stage_port_q];
  assign desc_ready = !stage_valid_q || stage_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_stop_q  <= 1'b0;
    end else begin
      if (desc_ready) begin
        stage_valid_q <= desc_valid;
      end else if (stage_reject) begin
        stage_valid_q <= 1'b0;
      end
      stage_stop_q <= !desc_ready && func_quiesce[stage_desc_q.func];
    end
  end

  // The stage loads whenever it is ready, valid or not. The input valid
  // alone in the enable of every stage flop left too little of the input
  // budget once hold repair had padded both. The chunk count and the length
  // check are formed from the registered descriptor for the same reason.
  always_ff @(posedge clk) begin
    if (desc_ready) begin
      stage_desc_q <= desc;
      stage_mrrs_q <= mrrs_bytes;
      stage_port_q <= port_view[desc.func];
    end
  end

  // Chunks spanned by the buffer, counted from its start rounded down to 64
  assign stage_span = (FRAME_LEN_W + 3)'(stage_desc_q.buffer[5:0]) +
                      (FRAME_LEN_W + 3)'(stage_desc_q.length) + (FRAME_LEN_W + 3)'(CHUNK_BYTES - 1);

  assign stage_entry = '{
      desc: stage_desc_q,
      chunks: CHUNK_COUNT_W'(stage_span >> $clog2(CHUNK_BYTES)),
      mrrs: stage_mrrs_q,
      bad: (stage_desc_q.length == '0) || (stage_desc_q.length > 16'(MAX_FRAME_BYTES))
    };

  // ===========================================================================
  // Port queues and parking
  // ===========================================================================

  // Each port has a queue and a parking queue, both with entry 0 at the head.
  // A head whose ring may not take more chunks moves to the parking queue, and
  // so does every later descriptor of a ring with a parked descriptor, so the
  // port queue never waits for one ring. A descriptor also leaves from any
  // entry when its function quiesces.
  intake_t                    main_entry    [TX_PORTS] [INTAKE_DEPTH];
  intake_t                    park_entry    [TX_PORTS] [  PARK_DEPTH];
  logic    [     COUNT_W-1:0] main_count    [TX_PORTS];
  logic    [PARK_COUNT_W-1:0] park_count    [TX_PORTS];
  logic    [INTAKE_DEPTH-1:0] main_live     [TX_PORTS];
  logic    [  PARK_DEPTH-1:0] park_live     [TX_PORTS];
  logic    [    TX_PORTS-1:0] main_fresh;
  logic    [    TX_PORTS-1:0] park_fresh;
  logic    [    TX_PORTS-1:0] park_room;
  logic    [    TX_PORTS-1:0] main_remove;
  logic    [    TX_PORTS-1:0] park_remove;
  logic    [      SLOT_W-1:0] main_slot     [TX_PORTS];
  logic    [ PARK_SLOT_W-1:0] park_slot     [TX_PORTS];
  logic    [    TX_PORTS-1:0] park_move;
  logic    [    TX_PORTS-1:0] main_valid;
  logic    [    TX_PORTS-1:0] park_valid;
  intake_t                    main_head     [TX_PORTS];
  intake_t                    park_head     [TX_PORTS];
  logic    [    TX_PORTS-1:0] park_has_ring;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_queue
    hep_dma_tx_queue #(
      .DEPTH(INTAKE_DEPTH)
    ) u_main (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (stage_push && (stage_port_q == 1'(q))),
      .push_entry  (stage_entry),
      .remove_valid(main_remove[q]),
      .remove_slot (main_slot[q]),
      .entries     (main_entry[q]),
      .count       (main_count[q]),
      .live        (main_live[q]),
      .room        (queue_room[q]),
      .head_fresh  (main_fresh[q])
    );

    hep_dma_tx_queue #(
      .DEPTH(PARK_DEPTH)
    ) u_park (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (park_move[q]),
      .push_entry  (main_head[q]),
      .remove_valid(park_remove[q]),
      .remove_slot (park_slot[q]),
      .entries     (park_entry[q]),
      .count       (park_count[q]),
      .live        (park_live[q]),
      .room        (park_room[q]),
      .head_fresh  (park_fresh[q])
    );

    assign main_valid[q] = (main_count[q] != '0);
    assign park_valid[q] = (park_count[q] != '0);
    assign main_head[q]  = main_entry[q][0];
    assign park_head[q]  = park_entry[q][0];

    always_comb begin
      park_has_ring[q] = 1'b0;
      for (int e = 0; e < PARK_DEPTH; e++) begin
        if (32'(e) < 32'(park_count[q]) &&
            park_entry[q][e].desc.ring == main_head[q].desc.ring) begin
          park_has_ring[q] = 1'b1;
        end
      end
    end
  end

  // Functions with a descriptor at the intake, for the quiesce acknowledge,
  // and functions whose port queue is nearly full or whose parked descriptors
  // fill their parking queue, for the queue manager
  always_comb begin
    logic [TX_PORTS-1:0] full;
    logic [NUM_FUNC-1:0] parked;
    func_waiting = '0;
    parked       = '0;
    if (stage_valid_q && (32'(stage_desc_q.func) < NUM_FUNC)) begin
      func_waiting[stage_desc_q.func] = 1'b1;
    end
    for (int q = 0; q < TX_PORTS; q++) begin
      for (int e = 0; e < INTAKE_DEPTH; e++) begin
        if (main_live[q][e] && (32'(main_entry[q][e].desc.func) < NUM_FUNC)) begin
          func_waiting[main_entry[q][e].desc.func] = 1'b1;
        end
      end
      for (int e = 0; e < PARK_DEPTH; e++) begin
        if (park_live[q][e] && (32'(park_entry[q][e].desc.func) < NUM_FUNC)) begin
          func_waiting[park_entry[q][e].desc.func] = 1'b1;
          if (park_live[q][PARK_HOLD-1]) parked[park_entry[q][e].desc.func] = 1'b1;
        end
      end

      // At least HOLD_LEVEL in the queue and the stage
      full[q] = main_live[q][HOLD_LEVEL-1] ||
                (main_live[q][HOLD_LEVEL-2] && stage_valid_q && stage_port_q == 1'(q));
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_hold[f] = full[port_view[f]] || parked[f];
    end
  end

  // ===========================================================================
  // Contexts per port
  // ===========================================================================

  // While the other port has a frame waiting for a context, a port may hold at
  // most half of them, so frames stuck on one port never hold what the other
  // port is owed. A head that lacks chunks of its own buffer is bounded by its
  // MAC, so it does not count as waiting.
  logic    [CTX_USED_W-1:0] ctx_used_q   [TX_PORTS];
  logic                     free_any;
  logic    [     CTX_W-1:0] free_index;
  logic    [  TX_PORTS-1:0] eligible;
  logic    [  TX_PORTS-1:0] waiting;
  logic    [  TX_PORTS-1:0] main_wait;
  logic    [  TX_PORTS-1:0] park_wait;
  logic    [  TX_PORTS-1:0] main_refuse;
  logic    [  TX_PORTS-1:0] park_refuse;
  logic    [  TX_PORTS-1:0] park_ahead;
  logic    [  TX_PORTS-1:0] main_stale;
  logic    [           1:0] ring_fit_q   [TX_PORTS];
  intake_t                  cand         [TX_PORTS];
  logic                     build_busy_q;
  logic                     prefer_q;
  logic                     pick_port;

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

    assign ctx_fit = free_any && (!waiting[1-q] || 32'(ctx_used_q[q]) < CONTEXTS / TX_PORTS);

    // A head that waits for chunks or for its ring's cap is bounded by its
    // own port, so it does not count as waiting. The parked head goes first,
    // and once its ring is below the cap the port queue's head waits for its
    // chunks too.
    assign main_refuse[q] = main_valid[q] &&
                            (main_head[q].bad || !func_open[main_head[q].desc.func]);
    assign park_refuse[q] = park_valid[q] && !func_open[park_head[q].desc.func];
    assign park_ahead[q]  = park_valid[q] && !park_refuse[q] && !park_fresh[q] && ring_fit_q[q][1];
    assign main_wait[q]   = main_valid[q] && !main_refuse[q] && !park_has_ring[q] &&
                            !park_ahead[q] && !main_stale[q] && !main_fresh[q] &&
                            ring_fit_q[q][0] && (main_head[q].chunks <= free_count[q]);
    assign park_wait[q]   = park_ahead[q] && (park_head[q].chunks <= free_count[q]);
    assign park_move[q]   = main_valid[q] && !main_refuse[q] && park_room[q] &&
                            (park_has_ring[q] || (!main_fresh[q] && !ring_fit_q[q][0]));
    assign waiting[q] = main_wait[q] || park_wait[q];
    assign eligible[q] = waiting[q] && ctx_fit;
    assign cand[q] = park_wait[q] ? park_head[q] : main_head[q];
  end

  // ===========================================================================
  // Ring cap
  // ===========================================================================

  // While the first waiting frame of a ring is not whole, the frames behind
  // it may hold at most RING_CAP chunks, but two frames are always allowed,
  // so that one ring alone keeps three jumbo frames in flight. The answer is
  // registered for the head that was asked, so a new head waits one cycle.
  // A frame admitted in the last cycle is not yet in the port's counts, so
  // its chunks are added and the two frames are not allowed. Rings that
  // share a slot of the port's counts are compared by slot.
  logic                     last_valid_q  [TX_PORTS];
  logic                     last_parked_q [TX_PORTS];
  logic [  RING_SLOT_W-1:0] last_ring_q;
  logic [CHUNK_COUNT_W-1:0] last_chunks_q;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_ring_cap
    for (genvar h = 0; h < 2; h++) begin : g_head
      logic [       RING_W-1:0] asked_ring;
      logic [CHUNK_COUNT_W-1:0] asked_chunks;
      logic [CHUNK_COUNT_W+1:0] ring_total;
      logic                     last_same;

      assign asked_ring = (h == 0) ? main_head[q].desc.ring : park_head[q].desc.ring;
      assign asked_chunks = (h == 0) ? main_head[q].chunks : park_head[q].chunks;
      assign query_ring[q][h] = asked_ring;
      assign last_same = last_valid_q[q] && (last_ring_q == asked_ring[RING_SLOT_W-1:0]);
      assign ring_total       = (CHUNK_COUNT_W + 2)'(query_held[q][h]) +
                                (CHUNK_COUNT_W + 2)'(asked_chunks) +
                                (last_same ? (CHUNK_COUNT_W + 2)'(last_chunks_q) : '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_fit_q[q][h] <= 1'b0;
        end else begin
          ring_fit_q[q][h] <= query_whole[q][h] || (query_few[q][h] && !last_same) ||
                              (ring_total <= (CHUNK_COUNT_W + 2)'(RING_CAP));
        end
      end
    end

    // A one-chunk parked head admitted in the last cycle is not in the answer
    // of the port queue's head, which can be of the same ring. That head
    // waits one cycle for an answer that counts it.
    assign main_stale[q] = last_parked_q[q] &&
                           (last_ring_q == main_head[q].desc.ring[RING_SLOT_W-1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid_q[q]  <= 1'b0;
        last_parked_q[q] <= 1'b0;
      end else begin
        last_valid_q[q]  <= alloc_valid && (pick_port == 1'(q));
        last_parked_q[q] <= alloc_valid && (pick_port == 1'(q)) && park_wait[q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      last_ring_q   <= alloc_desc.ring[RING_SLOT_W-1:0];
      last_chunks_q <= reserve_count;
    end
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
  assign alloc_desc   = cand[pick_port].desc;
  assign alloc_mrrs   = cand[pick_port].mrrs;
  assign alloc_record = take_chunk[pick_port];
  assign build_step   = build_busy_q;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_take
    assign build_port_hit[q] = (build_port_q == 1'(q));
    assign reserve_valid[q]  = alloc_valid && (pick_port == 1'(q));
    assign take_valid[q]     = reserve_valid[q] || (build_step && build_port_hit[q]);
    assign link_valid[q]     = build_step && build_port_hit[q];
  end

  assign reserve_count = cand[pick_port].chunks;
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
                                  (cand[pick_port].chunks == CHUNK_COUNT_W'(1));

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
        build_left_q <= cand[pick_port].chunks - 1'b1;
        build_busy_q <= (cand[pick_port].chunks != CHUNK_COUNT_W'(1));
        build_done_q <= (cand[pick_port].chunks == CHUNK_COUNT_W'(1));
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

  // A head is refused for a bad length or a closed function. A descriptor of
  // a quiescing function is refused from any entry of either queue, while
  // that queue's head is not leaving, or from the stage.
  logic                   reject_port;
  logic                   reject_prefer_q;
  logic    [TX_PORTS-1:0] reject_ok;
  logic    [TX_PORTS-1:0] reject_parked;
  intake_t                reject_entry    [TX_PORTS];

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_reject
    logic    [INTAKE_DEPTH-1:0] main_refused;
    logic    [  PARK_DEPTH-1:0] park_refused;
    logic    [INTAKE_DEPTH-1:0] main_first;
    logic    [  PARK_DEPTH-1:0] park_first;
    intake_t                    main_pick;
    intake_t                    park_pick;

    always_comb begin
      for (int e = 0; e < INTAKE_DEPTH; e++) begin
        main_refused[e] = (32'(e) < 32'(main_count[q])) && func_quiesce[main_entry[q][e].desc.func];
      end
      main_refused[0] = main_refused[0] || main_refuse[q];
      if (main_wait[q] || park_move[q]) main_refused = '0;
      for (int e = 0; e < PARK_DEPTH; e++) begin
        park_refused[e] = (32'(e) < 32'(park_count[q])) && func_quiesce[park_entry[q][e].desc.func];
      end
      park_refused[0] = park_refused[0] || park_refuse[q];
      if (park_wait[q]) park_refused = '0;
    end

    // First refused entry of each queue, as a one-hot select
    always_comb begin
      logic seen;
      seen = 1'b0;
      for (int e = 0; e < INTAKE_DEPTH; e++) begin
        main_first[e] = main_refused[e] && !seen;
        seen          = seen || main_refused[e];
      end
      seen = 1'b0;
      for (int e = 0; e < PARK_DEPTH; e++) begin
        park_first[e] = park_refused[e] && !seen;
        seen          = seen || park_refused[e];
      end
    end

    always_comb begin
      main_pick    = '0;
      park_pick    = '0;
      main_slot[q] = '0;
      park_slot[q] = '0;
      for (int e = 0; e < INTAKE_DEPTH; e++) begin
        main_pick    = main_pick | (main_first[e] ? main_entry[q][e] : '0);
        main_slot[q] = main_slot[q] | (main_first[e] ? SLOT_W'(e) : '0);
      end
      for (int e = 0; e < PARK_DEPTH; e++) begin
        park_pick    = park_pick | (park_first[e] ? park_entry[q][e] : '0);
        park_slot[q] = park_slot[q] | (park_first[e] ? PARK_SLOT_W'(e) : '0);
      end
      if (main_wait[q] || park_move[q]) main_slot[q] = '0;
      if (park_wait[q]) park_slot[q] = '0;
    end

    assign reject_parked[q] = (main_refused == '0);
    assign reject_entry[q]  = reject_parked[q] ? park_pick : main_pick;
    assign reject_ok[q]     = (main_refused != '0) || (park_refused != '0);
  end

  assign reject_port  = reject_ok[reject_prefer_q] ? reject_prefer_q : !reject_prefer_q;
  assign reject_valid = stage_stop || (reject_ok != '0);
  assign reject_func  = stage_stop ? stage_desc_q.func : reject_entry[reject_port].desc.func;
  assign reject_ring  = stage_stop ? stage_desc_q.ring : reject_entry[reject_port].desc.ring;
  assign reject_index = stage_stop ? stage_desc_q.index : reject_entry[reject_port].desc.index;
  assign reject_bad   = stage_stop ? 1'b0 : reject_entry[reject_port].bad;
  assign stage_reject = stage_stop && reject_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_prefer_q <= 1'b0;
    end else if (reject_take && !stage_stop) begin
      reject_prefer_q <= !reject_port;
    end
  end

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_pop
    logic admit_here;
    logic reject_here;

    assign admit_here = alloc_valid && (pick_port == 1'(q));
    assign reject_here = reject_take && !stage_stop && (reject_port == 1'(q));
    assign main_remove[q] = (admit_here && !park_wait[q]) || park_move[q] ||
                            (reject_here && !reject_parked[q]);
    assign park_remove[q] = (admit_here && park_wait[q]) || (reject_here && reject_parked[q]);
  end

endmodule
