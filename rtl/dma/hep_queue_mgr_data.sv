// =============================================================================
// hep_queue_mgr_data.sv : descriptor store, completions and stage outputs
// =============================================================================

module hep_queue_mgr_data
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter  int PAIRS       = NUM_QUEUE_PAIRS,
  parameter  int POOL_CHUNKS = CHUNKS,
  localparam int RINGS       = 2 * PAIRS
) (
  input logic clk,
  input logic rst_n,
  input logic clear_all,

  // Ring stage
  input logic                        stage2_valid,
  input stage_t                      stage2,
  input logic                        map_write_valid,
  input logic   [RING_W+WSLOT_W-1:0] map_write_addr,
  input logic   [       CHUNK_W-1:0] map_write_chunk,
  input logic                        done_clear_valid,
  input logic   [       CHUNK_W-1:0] done_clear_chunk,
  input logic   [    DESC_BATCH-1:0] done_clear_mask,
  input logic                        done_clear_check,
  input logic                        base_write_valid,
  input logic   [        RING_W-1:0] base_write_ring,
  input logic   [               1:0] base_write_dw,
  input logic   [              63:7] base_write_value,
  input logic   [  RING_INDEX_W-1:0] ring_head       [RINGS],
  input logic   [  RING_INDEX_W-1:0] ring_handout    [RINGS],
  input logic   [               3:0] ring_size_log   [RINGS],
  input logic   [         RINGS-1:0] ring_expired,

  // Descriptor fill
  input logic                    fill_valid,
  input logic [     CHUNK_W-1:0] fill_chunk[DESC_BATCH],
  input logic [  DESC_BATCH-1:0] fill_lanes,
  input logic [DESC_ENTRY_W-1:0] fill_entry[DESC_BATCH],

  // Completion reports
  input  logic                    rx_done_valid,
  input  desc_done_t              rx_done,
  output logic                    rx_done_ready,
  input  logic                    tx_done_valid,
  input  desc_done_t              tx_done,
  output logic                    tx_done_ready,
  output logic                    done_arm_valid,
  output logic       [RING_W-1:0] done_arm_ring,
  output logic                    done_check_valid,
  output logic       [RING_W-1:0] done_check_ring,

  // Outputs
  output logic                                     chunk_free_valid,
  output logic       [                CHUNK_W-1:0] chunk_free_id,
  output logic                                     wake_valid,
  output logic       [                 RING_W-1:0] wake_ring,
  output logic       [           RING_INDEX_W-1:0] wake_start,
  output logic                                     handout_result_valid,
  output logic       [                 WAIT_W-1:0] handout_result_entry,
  output logic                                     handout_result_retry,
  output logic                                     desc_rsp_valid,
  output desc_rsp_t                                desc_rsp,
  output logic                                     tx_push_valid,
  output tx_desc_t                                 tx_push,
  output logic                                     fetch_rec_valid,
  output fetch_rec_t                               fetch_rec,
  output logic                                     wb_rec_valid,
  output wb_rec_t                                  wb_rec,
  output logic       [DESC_BATCH*DESC_BYTES*8-1:0] wb_payload,
  output logic                                     wb_idle_valid,
  output logic       [                 RING_W-1:0] wb_idle_ring,
  output logic                                     wb_drop_valid,
  output logic       [            WB_RECORD_W-1:0] wb_drop_record,
  output logic                                     reg_rsp_valid,
  output logic       [                       63:0] reg_rsp_data,
  output logic       [               NUM_FUNC-1:0] stage_func_busy,
  output logic                                     commit_done_ok,
  output logic                                     rx_ok_valid,
  output logic       [                 RING_W-1:0] rx_ok_ring
);

  // RAM port budget, every RAM one read and one write a cycle:
  //   base:        write by register ops, read in stage 2
  //   map A:       write on chunk allocation, read by completion intake
  //   map B:       write on chunk allocation, read in stage 2
  //   descriptors: eight lanes, write by fill, read in stage 3
  //   completions: eight lanes, write by completion intake, read in stage 3

  localparam int BASE_LOW_W = 25;
  localparam int BASE_HIGH_W = 32;
  localparam int MAP_DEPTH = RINGS * CHUNKS_PER_RING;
  localparam int RING_PICK_W = $clog2(RINGS);
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int MAP_ADDR_W = RING_PICK_W + WSLOT_W;
  localparam int POOL_W = $clog2(POOL_CHUNKS);

  // Rings are numbered from 0 to RINGS - 1 inside the unit, TX rings after RX
  // rings. At the ports a TX ring keeps its full number (128 + pair), so
  // that a build with fewer pairs shows the same ring numbers.
  function automatic logic [RING_W-1:0] port_ring(logic [RING_W-1:0] ring);
    return RING_W'({ring[PAIR_W], QUEUE_W'(ring[PAIR_W-1:0])});
  endfunction

  function automatic logic [RING_W-1:0] unit_ring(logic [RING_W-1:0] ring);
    return RING_W'({ring[RING_W-1], ring[PAIR_W-1:0]});
  endfunction

  logic                  done_set_valid;
  logic [   CHUNK_W-1:0] done_set_chunk;
  logic [    SLOT_W-1:0] done_set_slot;

  // ===========================================================================
  // Done flags
  // ===========================================================================

  logic [DESC_BATCH-1:0] done_q         [POOL_CHUNKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < POOL_CHUNKS; c++) done_q[c] <= '0;
    end else if (clear_all) begin
      for (int c = 0; c < POOL_CHUNKS; c++) done_q[c] <= '0;
    end else begin
      // Each chunk updates from its own flags, with no read through the array
      for (int c = 0; c < POOL_CHUNKS; c++) begin
        logic [DESC_BATCH-1:0] flags;
        flags = done_q[c];
        if (done_clear_valid && done_clear_chunk == CHUNK_W'(c)) flags = flags & ~done_clear_mask;
        if (done_set_valid && done_set_chunk == CHUNK_W'(c)) begin
          flags = flags | (DESC_BATCH'(1) << done_set_slot);
        end
        done_q[c] <= flags;
      end
    end
  end

  assign commit_done_ok = !done_clear_check
                       || (done_q[POOL_W'(done_clear_chunk)] & done_clear_mask) == done_clear_mask;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic                    map_b_read;
  logic [  MAP_ADDR_W-1:0] map_b_addr;
  logic [     CHUNK_W-1:0] map_b_data;
  logic                    map_a_read;
  logic [  MAP_ADDR_W-1:0] map_a_addr;
  logic [  MAP_ADDR_W-1:0] map_write_unit_addr;
  logic [     CHUNK_W-1:0] map_a_data;
  logic                    base_read;
  logic [  BASE_LOW_W-1:0] base_low_data;
  logic [ BASE_HIGH_W-1:0] base_high_data;
  logic                    desc_read;
  logic [     CHUNK_W-1:0] desc_read_chunk;
  logic [DESC_ENTRY_W-1:0] desc_data           [DESC_BATCH];
  logic                    done_ram_read;
  logic [DONE_ENTRY_W-1:0] done_ram_data       [DESC_BATCH];
  logic                    done_ram_write;
  logic [     CHUNK_W-1:0] done_ram_chunk      [DESC_BATCH];
  logic [      SLOT_W-1:0] done_ram_slot;
  logic [DONE_ENTRY_W-1:0] done_ram_entry;

  hep_ram_1r1w #(
    .DEPTH(MAP_DEPTH),
    .WIDTH(CHUNK_W)
  ) u_map_a (
    .clk         (clk),
    .read_i      (map_a_read),
    .read_addr_i (map_a_addr),
    .read_data_o (map_a_data),
    .write_i     (map_write_valid),
    .write_addr_i(map_write_unit_addr),
    .write_data_i(map_write_chunk)
  );

  hep_ram_1r1w #(
    .DEPTH(MAP_DEPTH),
    .WIDTH(CHUNK_W)
  ) u_map_b (
    .clk         (clk),
    .read_i      (map_b_read),
    .read_addr_i (map_b_addr),
    .read_data_o (map_b_data),
    .write_i     (map_write_valid),
    .write_addr_i(map_write_unit_addr),
    .write_data_i(map_write_chunk)
  );

  hep_ram_1r1w #(
    .DEPTH(RINGS),
    .WIDTH(BASE_LOW_W)
  ) u_base_low (
    .clk         (clk),
    .read_i      (base_read),
    .read_addr_i (RING_PICK_W'(stage2.ring)),
    .read_data_o (base_low_data),
    .write_i     (base_write_valid && base_write_dw[0]),
    .write_addr_i(RING_PICK_W'(base_write_ring)),
    .write_data_i(base_write_value[31:7])
  );

  hep_ram_1r1w #(
    .DEPTH(RINGS),
    .WIDTH(BASE_HIGH_W)
  ) u_base_high (
    .clk         (clk),
    .read_i      (base_read),
    .read_addr_i (RING_PICK_W'(stage2.ring)),
    .read_data_o (base_high_data),
    .write_i     (base_write_valid && base_write_dw[1]),
    .write_addr_i(RING_PICK_W'(base_write_ring)),
    .write_data_i(base_write_value[63:32])
  );

  // The descriptor store is written a cycle after the line returns, from
  // registers loaded in every cycle, so that the completion's line data reach
  // the macros from flops and not through the hold padding of an input. A
  // descriptor is read only after its read has retired, and the retire queue
  // shows the read a cycle after this write lands at the earliest.
  logic [  DESC_BATCH-1:0] store_write_q;
  logic [     CHUNK_W-1:0] store_chunk_q [DESC_BATCH];
  logic [DESC_ENTRY_W-1:0] store_entry_q [DESC_BATCH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_write_q <= '0;
    else        store_write_q <= fill_valid ? fill_lanes : '0;
  end

  always_ff @(posedge clk) begin
    store_chunk_q <= fill_chunk;
    store_entry_q <= fill_entry;
  end

  for (genvar lane = 0; lane < DESC_BATCH; lane++) begin : g_lane
    hep_ram_1r1w #(
      .DEPTH(POOL_CHUNKS),
      .WIDTH(DESC_ENTRY_W)
    ) u_desc (
      .clk         (clk),
      .read_i      (desc_read),
      .read_addr_i (POOL_W'(desc_read_chunk)),
      .read_data_o (desc_data[lane]),
      .write_i     (store_write_q[lane]),
      .write_addr_i(POOL_W'(store_chunk_q[lane])),
      .write_data_i(store_entry_q[lane])
    );

    hep_ram_1r1w #(
      .DEPTH(POOL_CHUNKS),
      .WIDTH(DONE_ENTRY_W)
    ) u_done (
      .clk         (clk),
      .read_i      (done_ram_read),
      .read_addr_i (POOL_W'(desc_read_chunk)),
      .read_data_o (done_ram_data[lane]),
      .write_i     (done_ram_write && done_ram_slot == SLOT_W'(lane)),
      .write_addr_i(POOL_W'(done_ram_chunk[lane])),
      .write_data_i(done_ram_entry)
    );
  end

  // ===========================================================================
  // Stage 2: map and base reads
  // ===========================================================================

  logic   valid3_q;
  stage_t stage3_q;
  logic   valid4_q;
  stage_t stage4_q;

  assign map_b_read = stage2_valid && stage2.act && !stage2.chunk_known && stage2.kind != OP_REG
                   && !(stage2.kind == OP_HANDOUT && stage2.result != HO_OK);
  assign map_b_addr = {RING_PICK_W'(stage2.ring), wslot(stage2.index)};
  assign map_write_unit_addr = {map_write_addr[WSLOT_W+:RING_PICK_W], map_write_addr[WSLOT_W-1:0]};
  assign base_read = stage2_valid && stage2.need_base;

  assign wake_valid = stage2_valid && stage2.kind == OP_RETIRE && stage2.act;
  assign wake_ring = stage2.ring;
  assign wake_start = stage2.wake_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
    end else begin
      valid3_q <= stage2_valid && !clear_all;
      valid4_q <= valid3_q && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    stage3_q <= stage2;
  end

  // ===========================================================================
  // Stage 3: chunk known, descriptor and completion reads, address
  // ===========================================================================

  logic [   CHUNK_W-1:0] chunk3;
  logic [    ADDR_W-1:0] base3;
  logic [          25:0] addr_low3;
  logic [DESC_BATCH-1:0] done_bits3;

  assign chunk3 = stage3_q.chunk_known ? stage3_q.chunk : map_b_data;
  assign base3 = {
    stage3_q.read_base_high ? base_high_data : 32'd0,
    stage3_q.read_base_low ? base_low_data : 25'd0,
    7'd0
  };

  // The line offset is added to the low base word here and its carry to the
  // high word in stage 4, so that no 57-bit add follows the base RAM read.
  assign addr_low3 = {1'b0, base3[31:7]} + 26'(stage3_q.index[RING_INDEX_W-1:3]);

  assign desc_read_chunk = chunk3;
  assign desc_read       = valid3_q && stage3_q.act
                        && ((stage3_q.kind == OP_HANDOUT && stage3_q.result == HO_OK)
                            || stage3_q.kind == OP_TXPUSH || stage3_q.kind == OP_WBCHECK);
  assign done_ram_read = valid3_q && stage3_q.act && stage3_q.kind == OP_WBCHECK;
  assign done_bits3 = done_q[POOL_W'(chunk3)];

  assign chunk_free_valid = valid3_q && stage3_q.free_chunk;
  assign chunk_free_id = chunk3;

  // Lanes of the writeback group from head, and whether they reach its end
  logic [DESC_BATCH-1:0] span3;
  logic [DESC_BATCH-1:0] below3;
  logic                  reach_end3;

  always_comb begin
    logic [3:0] lanes;
    lanes      = (4'(stage3_q.count) > 4'(DESC_BATCH) - 4'(stage3_q.index[2:0]))
               ? 4'(DESC_BATCH) - 4'(stage3_q.index[2:0]) : stage3_q.count;
    span3 = DESC_BATCH'(((9'd1 << lanes) - 9'd1) << stage3_q.index[2:0]);
    below3 = DESC_BATCH'((9'd1 << stage3_q.index[2:0]) - 9'd1);
    reach_end3 = 4'(stage3_q.index[2:0]) + stage3_q.count >= 4'(DESC_BATCH);
  end

  logic [   CHUNK_W-1:0] chunk4_q;
  logic [          25:0] addr_low4_q;
  logic [    ADDR_W-1:0] addr4;
  logic [    ADDR_W-1:0] base4_q;
  logic [DESC_BATCH-1:0] done_bits4_q;
  logic [DESC_BATCH-1:0] span4_q;
  logic [DESC_BATCH-1:0] below4_q;
  logic                  reach_end4_q;

  always_ff @(posedge clk) begin
    stage4_q     <= stage3_q;
    chunk4_q     <= chunk3;
    addr_low4_q  <= addr_low3;
    base4_q      <= base3;
    done_bits4_q <= done_bits3;
    span4_q      <= span3;
    below4_q     <= below3;
    reach_end4_q <= reach_end3;
  end

  // ===========================================================================
  // Stage 4: outputs
  // ===========================================================================

  logic [      SLOT_W-1:0] slot4;
  logic [DESC_ENTRY_W-1:0] entry4;

  assign addr4 = {
    base4_q[ADDR_W-1:32] + 32'(addr_low4_q[25]), addr_low4_q[24:0], stage4_q.index[2:0], 4'd0
  };
  logic [3:0] run;
  logic       run_full;
  logic       wb_go;

  assign slot4  = stage4_q.index[2:0];
  assign entry4 = desc_data[slot4];

  // Done run from head within its group
  always_comb begin
    logic [DESC_BATCH-1:0] usable;
    logic [DESC_BATCH-1:0] from_head;
    logic                  stop;
    usable    = done_bits4_q & span4_q;
    from_head = usable >> slot4;
    run       = '0;
    stop      = 1'b0;
    for (int j = 0; j < DESC_BATCH; j++) begin
      if (!stop && from_head[j]) run = 4'(j + 1);
      else stop = 1'b1;
    end
    run_full = reach_end4_q && (done_bits4_q | below4_q) == '1;
    wb_go    = usable[slot4] && (run_full || stage4_q.expired);
  end

  always_comb begin
    wb_payload = '0;
    for (int j = 0; j < DESC_BATCH; j++) begin
      logic [SLOT_W-1:0] lane;
      lane = SLOT_W'(slot4 + SLOT_W'(j));
      if (4'(j) < run) begin
        wb_payload[j*128+:64]    = desc_data[lane][DESC_ENTRY_W-1:16];
        wb_payload[j*128+64+:16] = done_ram_data[lane][DONE_ENTRY_W-1:8];
        wb_payload[j*128+80+:8]  = done_ram_data[lane][7:0];
        wb_payload[j*128+88+:8]  = 8'h01;
      end
    end
  end

  logic is_handout4;
  logic is_push4;
  logic is_wb4;

  assign is_handout4          = valid4_q && stage4_q.kind == OP_HANDOUT;
  assign is_push4             = valid4_q && stage4_q.kind == OP_TXPUSH && stage4_q.act;
  assign is_wb4               = valid4_q && stage4_q.kind == OP_WBCHECK && stage4_q.act;

  assign handout_result_valid = is_handout4;
  assign handout_result_entry = stage4_q.entry;
  assign handout_result_retry = stage4_q.result == HO_RETRY;

  // The answer to RX DMA is registered, because the lane select behind the
  // descriptor RAM leaves too little of the cycle for a path to another unit.
  logic                   answer_valid;
  desc_rsp_t              answer;
  logic                   desc_rsp_valid_q;
  desc_rsp_t              desc_rsp_q;
  logic      [FUNC_W-1:0] desc_rsp_func_q;

  always_comb begin
    answer_valid = is_handout4 && stage4_q.result != HO_RETRY;
    answer       = '0;
    answer.ctx   = stage4_q.ctx;
    answer.ring  = port_ring(stage4_q.ring);
    case (stage4_q.result)
      HO_OK: begin
        answer.status = DQ_OK;
        answer.index  = stage4_q.index;
        answer.buffer = entry4[DESC_ENTRY_W-1:16];
        answer.length = entry4[15:0];
      end
      HO_EMPTY: answer.status = DQ_EMPTY;
      default:  answer.status = DQ_DISABLED;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_rsp_valid_q <= 1'b0;
    end else begin
      desc_rsp_valid_q <= answer_valid && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_valid) begin
      desc_rsp_q      <= answer;
      desc_rsp_func_q <= stage4_q.func;
    end
  end

  assign desc_rsp_valid   = desc_rsp_valid_q;
  assign desc_rsp         = desc_rsp_q;

  assign tx_push_valid    = is_push4;
  assign tx_push.ring     = port_ring(stage4_q.ring);
  assign tx_push.func     = stage4_q.func;
  assign tx_push.index    = stage4_q.index;
  assign tx_push.buffer   = entry4[DESC_ENTRY_W-1:16];
  assign tx_push.length   = entry4[15:0];

  assign fetch_rec_valid  = valid4_q && stage4_q.kind == OP_FETCH && stage4_q.act;
  assign fetch_rec.slot   = stage4_q.slot;
  assign fetch_rec.ring   = stage4_q.ring;
  assign fetch_rec.func   = stage4_q.func;
  assign fetch_rec.start  = stage4_q.index;
  assign fetch_rec.finish = stage4_q.wake_start;
  assign fetch_rec.count  = stage4_q.count;
  assign fetch_rec.chunk  = chunk4_q;
  assign fetch_rec.addr   = addr4;

  // RX frames of status 0 in the run, counted as delivered once written back
  logic [DESC_BATCH-1:0] run_mask;
  logic [DESC_BATCH-1:0] ok_lanes;
  logic [           3:0] delivered4;

  assign run_mask = DESC_BATCH'(((9'd1 << run) - 9'd1) << slot4);

  always_comb begin
    for (int lane = 0; lane < DESC_BATCH; lane++) begin
      ok_lanes[lane] = run_mask[lane] && done_ram_data[lane][7:0] == 8'(DESC_ST_OK);
    end
    delivered4 = '0;
    if (!stage4_q.ring[PAIR_W]) begin
      for (int lane = 0; lane < DESC_BATCH; lane++) delivered4 = delivered4 + 4'(ok_lanes[lane]);
    end
  end

  assign wb_rec_valid     = is_wb4 && wb_go;
  assign wb_rec.delivered = delivered4;
  assign wb_rec.unwritten = stage4_q.unwritten;
  assign wb_rec.outcome   = stage4_q.outcome;
  assign wb_rec.record    = stage4_q.record;
  assign wb_rec.ring      = stage4_q.ring;
  assign wb_rec.func      = stage4_q.func;
  assign wb_rec.count     = run;
  assign wb_rec.chunk     = chunk4_q;
  assign wb_rec.addr      = addr4;

  assign wb_idle_valid    = is_wb4 && !wb_go;
  assign wb_idle_ring     = stage4_q.ring;
  assign wb_drop_valid    = is_wb4 && !wb_go;
  assign wb_drop_record   = stage4_q.record;

  assign reg_rsp_valid    = valid4_q && stage4_q.kind == OP_REG && stage4_q.act;
  assign reg_rsp_data     = stage4_q.need_base ? base4_q : stage4_q.rdata;

  // ===========================================================================
  // Completion intake
  // ===========================================================================
  // One report a cycle, alternating between RX and TX when both wait. A report
  // outside the ring's handed-out range is dropped, which covers reports that
  // race with a ring reset. Each source has a queue of two, so that its ready
  // comes from the queue's ready flop and clear_all alone.

  localparam int DONE_QUEUE_DEPTH = 2;

  logic       rx_head_valid;
  desc_done_t rx_head;
  logic       tx_head_valid;
  desc_done_t tx_head;
  logic       intake_tx_first_q;
  logic       take_rx;
  logic       take_tx;
  logic       intake_valid_q;
  logic       intake_rx_q;
  desc_done_t intake_q;
  logic       intake_in_range;
  logic       set_valid_q;
  desc_done_t set_q;

  hep_fifo #(
    .WIDTH($bits(desc_done_t)),
    .DEPTH(DONE_QUEUE_DEPTH)
  ) u_rx_done_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_all),
    .push_valid_i(rx_done_valid),
    .push_ready_o(rx_done_ready),
    .push_data_i (rx_done),
    .pop_valid_o (rx_head_valid),
    .pop_ready_i (take_rx),
    .pop_data_o  (rx_head),
    .count_o     ()
  );

  hep_fifo #(
    .WIDTH($bits(desc_done_t)),
    .DEPTH(DONE_QUEUE_DEPTH)
  ) u_tx_done_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_all),
    .push_valid_i(tx_done_valid),
    .push_ready_o(tx_done_ready),
    .push_data_i (tx_done),
    .pop_valid_o (tx_head_valid),
    .pop_ready_i (take_tx),
    .pop_data_o  (tx_head),
    .count_o     ()
  );

  assign take_tx = tx_head_valid && (intake_tx_first_q || !rx_head_valid);
  assign take_rx = rx_head_valid && !take_tx;

  // The report is reset because it addresses the chunk map in every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q    <= 1'b0;
      intake_rx_q       <= 1'b0;
      intake_tx_first_q <= 1'b0;
      intake_q          <= '0;
    end else begin
      intake_valid_q <= (take_rx || take_tx) && !clear_all;
      if (take_rx || take_tx) begin
        intake_rx_q       <= take_rx;
        intake_tx_first_q <= take_rx;
        intake_q          <= take_tx ? tx_head : rx_head;
        intake_q.ring     <= unit_ring(take_tx ? tx_head.ring : rx_head.ring);
      end
    end
  end

  always_comb begin
    logic [RING_INDEX_W-1:0] mask;
    logic [RING_INDEX_W-1:0] head;
    head = ring_head[RING_PICK_W'(intake_q.ring)];
    mask = RING_INDEX_W'((13'd1 << ring_size_log[RING_PICK_W'(intake_q.ring)]) - 13'd1);
    intake_in_range = ((intake_q.index - head) & mask)
                    < ((ring_handout[RING_PICK_W'(intake_q.ring)] - head) & mask);
  end

  // Every RX frame reported with status 0 waits for the outcome of its
  // writeback, in range or not
  assign rx_ok_valid = intake_valid_q && intake_rx_q && intake_q.status == DESC_ST_OK;
  assign rx_ok_ring  = intake_q.ring;

  // The chunk map is read in every cycle, so that its read enable, which
  // reaches every macro, has no logic in front of it
  assign map_a_read = 1'b1;
  assign map_a_addr = {RING_PICK_W'(intake_q.ring), wslot(intake_q.index)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_q <= 1'b0;
    end else begin
      set_valid_q <= intake_valid_q && intake_in_range && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_valid_q) set_q <= intake_q;
  end

  // The chunk from the map is registered before it addresses the done flags
  logic                     mark_valid_q;
  desc_done_t               mark_q;
  logic       [CHUNK_W-1:0] mark_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else begin
      mark_valid_q <= set_valid_q && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (set_valid_q) begin
      mark_q       <= set_q;
      mark_chunk_q <= map_a_data;
    end
  end

  // Each lane of the completion RAM keeps its own write address, loaded only
  // for a completion of its lane, so that no register drives every macro.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DESC_BATCH; lane++) begin
      if (set_valid_q && set_q.index[2:0] == SLOT_W'(lane)) done_ram_chunk[lane] <= map_a_data;
    end
  end

  assign done_ram_write = mark_valid_q;
  assign done_ram_slot  = mark_q.index[2:0];
  assign done_ram_entry = {mark_q.length, mark_q.status};

  assign done_set_valid = mark_valid_q;
  assign done_set_chunk = mark_chunk_q;
  assign done_set_slot  = mark_q.index[2:0];

  // The group's flags with this completion are checked a cycle later. A later
  // completion of the same group reads the flags after this one is set.
  logic                    check_valid_q;
  logic [      RING_W-1:0] check_ring_q;
  logic [RING_INDEX_W-1:0] check_index_q;
  logic [  DESC_BATCH-1:0] check_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= mark_valid_q && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_valid_q) begin
      check_ring_q  <= mark_q.ring;
      check_index_q <= mark_q.index;
      check_bits_q  <= done_q[POOL_W'(mark_chunk_q)] | (DESC_BATCH'(1) << mark_q.index[2:0]);
    end
  end

  // Ask for a writeback check when the head's group is done to its end, or
  // when the ring's timer has expired.
  always_comb begin
    logic [RING_INDEX_W-1:0] head;
    logic [  DESC_BATCH-1:0] below_head;
    head = ring_head[RING_PICK_W'(check_ring_q)];
    below_head = DESC_BATCH'((9'd1 << head[2:0]) - 9'd1);
    done_check_valid = check_valid_q &&
      ((wslot(check_index_q) == wslot(head) && (check_bits_q | below_head) == '1) ||
       ring_expired[RING_PICK_W'(check_ring_q)]);
  end

  assign done_check_ring = check_ring_q;
  assign done_arm_valid  = check_valid_q;
  assign done_arm_ring   = check_ring_q;

  // ===========================================================================
  // Activity for the quiesce acknowledge
  // ===========================================================================

  // A waiting completion report, or one in the intake, holds every function,
  // as its own function is not stored with it
  always_comb begin
    stage_func_busy = '0;
    if (stage2_valid) stage_func_busy[stage2.func] = 1'b1;
    if (valid3_q) stage_func_busy[stage3_q.func] = 1'b1;
    if (valid4_q) stage_func_busy[stage4_q.func] = 1'b1;
    if (desc_rsp_valid_q) stage_func_busy[desc_rsp_func_q] = 1'b1;
    if (rx_head_valid || tx_head_valid || intake_valid_q) stage_func_busy = '1;
  end

endmodule
