// =============================================================================
// tb_dma_tx.sv : TX DMA against queue, tracker, translation and port models
// =============================================================================

module tb_dma_tx
  import hep_pkg::*;
  import hep_dma_tx_pkg::FBUF_CHUNKS;
#(
  parameter int unsigned CONTEXTS = DMA_TX_CTX,
  parameter int unsigned CHUNKS   = FBUF_CHUNKS,
  parameter int unsigned RINGS    = 1 << RING_W,
  parameter int unsigned TX_PINS  = XL_TX_PIN_IDS
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned FUNCS = 6;
  localparam int unsigned PIN_IDS = 1 << XL_CTX_W;
  localparam int unsigned QUIESCE_FUNC = 2;
  localparam longint unsigned XL_KEY = 64'h0000_3000_0000_0000;
  localparam int unsigned LOST_RING = 136;
  localparam int unsigned LOST_INDEX = 200;
  localparam longint unsigned LOST_CYCLES = 4000;
  localparam longint unsigned LOST_SETTLE = 1000;
  localparam int unsigned QUIESCE_HOLD_FILL = 6000;
  localparam int unsigned QUIESCE_HOLD_AFTER = 3000;

  int unsigned                    desc_target;
  int unsigned                    ready_percent;
  int unsigned                    latency_min;
  int unsigned                    latency_max;
  int unsigned                    watchdog_cycles;
  int unsigned                    mrrs_bytes;
  bit                             quiesce_test;
  bit                             quiesce_hold_test;
  bit                             one_ring_test;
  int unsigned                    peak_parked     [2];
  bit                             quiesce_hold_active;
  longint unsigned                quiesce_start;
  longint unsigned                quiesce_acked;
  longint unsigned                last_read_end   [NUM_FUNC];
  bit                             perf_test;
  bit                             line_test;
  bit                             cross_test;
  bit                             lost_test;
  bit                             jumbo_only;
  bit                             holdoff_test;
  bit                             ring_test;
  bit                             odd_test;
  bit                             short_test;
  bit                             withdraw_test;
  bit                             withdrawn_error_test;
  int unsigned                    withdrawn_reads;
  int unsigned                    frame_size;
  longint unsigned                holdoff_start;
  longint unsigned                holdoff_cycles;
  bit                             holdoff_active;
  int unsigned                    ring_turn;
  int unsigned                    perf_turn;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  func_ctrl_t                     cfg_func_ctrl;
  logic            [NUM_FUNC-1:0] quiesce_ack;
  logic            [NUM_FUNC-1:0] reset_ack;
  logic                           eg_req_valid;
  egress_req_t                    eg_req;
  logic                           eg_req_ready;
  logic                           eg_data_valid;
  egress_data_t                   eg_data;
  logic                           alloc_valid;
  tag_alloc_req_t                 alloc;
  logic                           alloc_ready;
  logic            [   TAG_W-1:0] alloc_tag;
  logic                           rd_done_valid;
  read_done_t                     rd_done;
  logic                           cpl_rd_valid;
  cpl_rd_req_t                    cpl_rd;
  logic                           cpl_rd_data_valid;
  logic            [  DATA_W-1:0] cpl_rd_data;
  logic                           tag_release_valid;
  logic            [   TAG_W-1:0] tag_release;
  logic                           xl_req_valid;
  xlate_req_t                     xl_req;
  logic                           xl_req_ready;
  logic                           xl_rsp_valid;
  xlate_rsp_t                     xl_rsp;
  logic                           xl_release_valid;
  pin_release_t                   xl_release;
  logic                           desc_valid;
  tx_desc_t                       desc;
  logic                           desc_ready;
  logic            [NUM_FUNC-1:0] func_hold;
  logic                           done_valid;
  desc_done_t                     done;
  logic                           done_ready;
  logic                           port_valid        [2];
  axis_beat_t                     port_beat         [2];
  logic                           port_ready        [2];
  logic                           count_valid;
  count_event_t                   count;
  logic                           count_ready;
  reg_req_t                       reg_req;
  logic                           reg_req_valid;
  logic                           reg_rsp_valid;
  reg_rsp_t                       reg_rsp;

  hep_dma_tx #(
    .CONTEXTS(CONTEXTS),
    .CHUNKS  (CHUNKS),
    .RINGS   (RINGS),
    .PIN_IDS (TX_PINS)
  ) dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cfg_func_ctrl            (cfg_func_ctrl),
    .dmatx_cfg_quiesce_ack    (quiesce_ack),
    .dmatx_cfg_reset_ack      (reset_ack),
    .dmatx_tlptx_req_valid    (eg_req_valid),
    .dmatx_tlptx_req          (eg_req),
    .tlptx_dmatx_req_ready    (eg_req_ready),
    .dmatx_tlptx_data_valid   (eg_data_valid),
    .dmatx_tlptx_data         (eg_data),
    .tlptx_dmatx_data_ready   (1'b1),
    .dmatx_cpl_alloc_valid    (alloc_valid),
    .dmatx_cpl_alloc          (alloc),
    .cpl_dmatx_alloc_ready    (alloc_ready),
    .cpl_dmatx_alloc_tag      (alloc_tag),
    .cpl_dmatx_done_valid     (rd_done_valid),
    .cpl_dmatx_done           (rd_done),
    .dmatx_cpl_rd_valid       (cpl_rd_valid),
    .dmatx_cpl_rd             (cpl_rd),
    .cpl_dmatx_rd_data_valid  (cpl_rd_data_valid),
    .cpl_dmatx_rd_data        (cpl_rd_data),
    .dmatx_cpl_release_valid  (tag_release_valid),
    .dmatx_cpl_release_tag    (tag_release),
    .dmatx_xlate_req_valid    (xl_req_valid),
    .dmatx_xlate_req          (xl_req),
    .xlate_dmatx_req_ready    (xl_req_ready),
    .xlate_dmatx_rsp_valid    (xl_rsp_valid),
    .xlate_dmatx_rsp          (xl_rsp),
    .dmatx_xlate_release_valid(xl_release_valid),
    .dmatx_xlate_release      (xl_release),
    .qmgr_dmatx_desc_valid    (desc_valid),
    .qmgr_dmatx_desc          (desc),
    .dmatx_qmgr_desc_ready    (desc_ready),
    .dmatx_qmgr_func_hold     (func_hold),
    .dmatx_qmgr_done_valid    (done_valid),
    .dmatx_qmgr_done          (done),
    .qmgr_dmatx_done_ready    (done_ready),
    .dmatx_port0_valid        (port_valid[0]),
    .dmatx_port0_beat         (port_beat[0]),
    .port0_dmatx_ready        (port_ready[0]),
    .dmatx_port1_valid        (port_valid[1]),
    .dmatx_port1_beat         (port_beat[1]),
    .port1_dmatx_ready        (port_ready[1]),
    .dmatx_stats_count_valid  (count_valid),
    .dmatx_stats_count        (count),
    .stats_dmatx_count_ready  (count_ready),
    .mmio_reg_req             (reg_req),
    .mmio_reg_req_valid       (reg_req_valid),
    .reg_mmio_rsp_valid       (reg_rsp_valid),
    .reg_mmio_rsp             (reg_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned     errors;
  int unsigned     checks;
  longint unsigned cycle;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Host memory holds a fixed pattern of its physical address. The upper bits
  // are folded in so that buffers 2 MB apart differ, because the port sinks
  // match a frame against every ring's head by its bytes.
  function automatic logic [7:0] host_byte(longint unsigned phys);
    return 8'((phys * 64'd2654435761) >> 13) ^ 8'(phys >> 5) ^ 8'(phys >> 21) ^ 8'(phys >> 29) ^
           8'(phys >> 37);
  endfunction

  function automatic longint unsigned translate(int unsigned func, longint unsigned iova);
    return (func == 0) ? iova : (iova ^ XL_KEY ^ (64'(func) << 44));
  endfunction

  function automatic int unsigned mrrs_limit();
    return mrrs_bytes;
  endfunction

  // ===========================================================================
  // Descriptor records
  // ===========================================================================

  class tx_frame;
    int unsigned     id;
    int unsigned     func;
    int unsigned     ring;
    int unsigned     index;
    longint unsigned buffer;
    int unsigned     length;
    int unsigned     port;
    bit              bad_length;
    bit              large_pages;
    int              fault_lookup;
    int unsigned     lookups;
    int              error_offset;
    read_status_e    error_kind;
    desc_status_e    expect_status;
    bit              may_abort;
    bit              admitted;
    bit              done_seen;
    desc_status_e    done_status;
    bit              sent;
    int unsigned     read_offset;
    int unsigned     reads_open;
    int unsigned     pins_held;
    int unsigned     look_offset;
    bit              look_failed;
    bit              withdrawn;

    function new(int unsigned id);
      this.id      = id;
      fault_lookup = -1;
      error_offset = -1;
    endfunction

    function int unsigned lines_spanned();
      return int'(((buffer & 63) + length + 63) / 64);
    endfunction

    function int unsigned page_count();
      return int'(((buffer & 64'hFFF) + length - 1) >> 12) + 1;
    endfunction
  endclass

  tx_frame         lost_frame;
  longint unsigned lost_start;
  bit              lost_released;
  longint unsigned lost_other_bytes;
  tx_frame         all_frames     [        $];
  tx_frame         admit_order    [        2] [           $];
  tx_frame         ring_queue     [NUM_RINGS] [           $];
  tx_frame         slot_frame     [  PIN_IDS];
  bit              slot_active    [  PIN_IDS];
  longint unsigned slot_start     [  PIN_IDS];
  longint unsigned slot_end       [  PIN_IDS];
  pin_handle_t     slot_handle    [  PIN_IDS];
  int unsigned     slot_reads_open[  PIN_IDS];
  int unsigned     peak_pins;
  int unsigned     warm_lookups;
  int unsigned     ring_next_index[NUM_RINGS];
  int              expected_counts[ NUM_FUNC] [NUM_COUNTERS];
  int unsigned     flex_counts    [ NUM_FUNC];
  int unsigned     descs_made;
  int unsigned     descs_done;
  int unsigned     frames_sent;
  int unsigned     errors_seen;
  bit              quiesce_active;
  bit              configured;
  logic            func_port      [ NUM_FUNC];

  function automatic void expect_count(tx_frame f);
    counter_e counter = (f.expect_status == DESC_ST_OK) ? CNT_TX_SENT : CNT_TX_ERROR;
    if (!f.may_abort) expected_counts[f.func][counter]++;
  endfunction

  // ===========================================================================
  // Queue manager model
  // ===========================================================================

  longint unsigned buffer_window;

  function automatic int unsigned pick_func();
    int unsigned func = $urandom_range(FUNCS - 1);
    // Rate runs use two VFs of port 0, the hold-off run four VFs of both
    // ports, and the ring run the eight rings of port 0
    if (perf_test) begin
      func      = holdoff_test ? 1 + perf_turn % 4 : 2 + 2 * (perf_turn % 2);
      perf_turn = perf_turn + 1;
    end
    if (ring_test) func = (ring_turn < 4) ? 2 : 4;
    if (lost_test || one_ring_test) func = 2;
    if (quiesce_active && func == QUIESCE_FUNC) func = QUIESCE_FUNC + 1;
    return func;
  endfunction

  function automatic tx_frame make_frame(int unsigned func);
    tx_frame     f;
    int unsigned kind = $urandom_range(99);
    int unsigned place = $urandom_range(3);
    f      = new(descs_made + 1);
    f.func = func;
    f.ring = 128 + f.func * 4 + $urandom_range(3);
    if (ring_test || lost_test) begin
      f.ring    = 128 + f.func * 4 + ring_turn % 4;
      ring_turn = (ring_turn + 1) % 8;
    end
    if (one_ring_test) f.ring = 128 + f.func * 4;
    f.index                 = ring_next_index[f.ring];
    ring_next_index[f.ring] = (f.index + 1) % 4096;
    f.port                  = func_port[f.func];
    if (ring_test) f.length = (f.ring % 2 == 0) ? 9216 : 64;
    else if (perf_test) f.length = frame_size;
    else if (jumbo_only) f.length = $urandom_range(MAX_FRAME_BYTES, 8000);
    else if (short_test) f.length = $urandom_range(400, 60);
    else if (kind < 40) f.length = $urandom_range(300, 60);
    else if (kind < 75) f.length = $urandom_range(2000, 301);
    else f.length = $urandom_range(MAX_FRAME_BYTES, 2001);
    // Own 64 KB window, often one byte or a few bytes before a 4 KB boundary
    f.buffer = (buffer_window << 16) | (64'($urandom_range(1)) << 34);
    buffer_window++;
    case (place)
      0:       f.buffer += 64'(4096 * $urandom_range(3) + 4095);
      1:       f.buffer += 64'(4096 * $urandom_range(3) + 4096 - $urandom_range(64, 2));
      2:       f.buffer += 64'(4096 * $urandom_range(3));
      default: f.buffer += 64'($urandom_range(20000));
    endcase
    // Buffers that end in the next page, so every frame takes two pins
    if (cross_test) begin
      f.buffer = (buffer_window - 1) << 16 | (64'($urandom_range(1)) << 34);
      f.buffer += 64'(4096 * $urandom_range(3) + 4096 - $urandom_range(f.length - 1, 1));
    end
    // One frame of the first ring loses a completion, which times out
    if (lost_test && f.ring == LOST_RING && f.index == LOST_INDEX) begin
      f.error_offset = 0;
      f.error_kind   = RD_TIMEOUT;
      lost_frame     = f;
    end
    // Odd-offset run: every byte offset of a line in turn, and each offset in
    // turn ending its first page within a few lines, so that the frame crosses
    // into the next page, or held inside one page. Lengths run from one byte
    // to the largest frame. The turns are fixed, so every offset is sent both
    // ways whatever the seed.
    if (odd_test) begin
      automatic int unsigned lead = descs_made % 64;
      automatic bit          two_pages = ((descs_made / 64) % 2 == 0);
      automatic int unsigned span = $urandom_range(99);
      if (span < 25) f.length = $urandom_range(64, 1);
      else if (span < 60) f.length = $urandom_range(700, 65);
      else f.length = $urandom_range(MAX_FRAME_BYTES, 701);
      f.buffer = (buffer_window - 1) << 16 | (64'($urandom_range(1)) << 34);
      if (two_pages) begin
        automatic int unsigned to_end = 64 * $urandom_range(12, 1) - lead;
        f.buffer += 64'(4096 * $urandom_range(3) + 4096 - to_end);
        if (f.length <= to_end) f.length = to_end + 1 + $urandom_range(63);
      end else begin
        automatic int unsigned start = 64 * $urandom_range(63) + lead;
        f.buffer += 64'(4096 * $urandom_range(3) + start);
        if (f.length > 4096 - start) f.length = 4096 - start;
      end
    end
    if (!perf_test && !ring_test && !odd_test && !lost_test && $urandom_range(99) < 4) begin
      f.bad_length = 1'b1;
      f.length     = $urandom_range(1) ? 0 : $urandom_range(16000, MAX_FRAME_BYTES + 1);
    end
    f.large_pages   = !cross_test && ($urandom_range(3) == 0);
    f.expect_status = (f.error_offset >= 0) ? DESC_ST_READ_ERROR : DESC_ST_OK;
    if (f.bad_length) begin
      f.expect_status = DESC_ST_BAD_LENGTH;
    end else if (!perf_test && !ring_test && !odd_test && !lost_test && f.func != 0 && $urandom_range(
        99
      ) < 8) begin
      f.fault_lookup  = f.large_pages ? 0 : $urandom_range(f.page_count() - 1);
      f.expect_status = DESC_ST_XLATE;
    end else if (!perf_test && !ring_test && !odd_test && !lost_test && $urandom_range(99) < 8) begin
      f.error_offset  = $urandom_range(f.length - 1);
      f.error_kind    = read_status_e'($urandom_range(4, 1));
      f.expect_status = DESC_ST_READ_ERROR;
      // Every second failed read ends as withdrawn, with Bus Master Enable set
      if (withdrawn_error_test && f.id % 2 == 1) begin
        f.error_kind    = RD_WITHDRAWN;
        f.expect_status = DESC_ST_XLATE;
      end
    end
    descs_made++;
    all_frames.push_back(f);
    ring_queue[f.ring].push_back(f);
    if (!f.bad_length) admit_order[f.port].push_back(f);
    expect_count(f);
    return f;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      done_ready <= 1'b0;
    end else begin
      if (!desc_valid || desc_ready) begin
        automatic int unsigned func = pick_func();
        desc_valid <= 1'b0;
        // The queue manager hands out nothing of a function that DMA holds
        if (configured && descs_made < desc_target && !func_hold[func] &&
            (perf_test || $urandom_range(
            99
          ) < 40)) begin
          automatic tx_frame f = make_frame(func);
          desc_valid <= 1'b1;
          desc <= '{
            ring: RING_W'(f.ring),
            func: FUNC_W'(f.func),
            index: RING_INDEX_W'(f.index),
            buffer: f.buffer,
            length: 16'(f.length)
          };
        end
      end
      done_ready <= perf_test || ($urandom_range(99) < ready_percent);
    end
  end

  // Descriptor reports
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      automatic tx_frame f = null;
      foreach (all_frames[i]) begin
        if (all_frames[i].ring == done.ring && all_frames[i].index == done.index &&
            !all_frames[i].done_seen) begin
          f = all_frames[i];
          break;
        end
      end
      check(f != null, $sformatf("report for unknown ring %0d index %0d", done.ring, done.index));
      if (f != null) begin
        f.done_seen   = 1'b1;
        f.done_status = done.status;
        descs_done++;
        if (f.may_abort && done.status == DESC_ST_XLATE && done.length == 0) begin
          // aborted by the quiesce
        end else begin
          check(done.status == f.expect_status, $sformatf(
                "frame %0d status %0d, expected %0d", f.id, done.status, f.expect_status));
          check(done.length == ((f.expect_status == DESC_ST_OK) ? f.length : 0), $sformatf(
                "frame %0d reported length %0d", f.id, done.length));
        end
        if (done.status != DESC_ST_OK) errors_seen++;
      end
    end
  end

  // ===========================================================================
  // Completion tracker model
  // ===========================================================================

  typedef struct {
    bit              allocated;
    bit              issued;
    bit              done;
    bit              failed;
    int unsigned     lines;
    int unsigned     lines_read;
    int unsigned     func;
    tx_frame         f;
    longint unsigned phys;
    int unsigned     length;
    int              pin_slot;
  } tag_t;

  typedef struct {
    longint unsigned due;
    int unsigned     tag;
    read_status_e    status;
  } timed_done_t;

  tag_t            tags            [NUM_TAGS];
  timed_done_t     done_due        [       $];
  int              pool_free;
  int              peak_lines;
  longint unsigned bytes_in_flight;
  longint unsigned peak_in_flight;
  logic            tag_offer;
  int              pool_shown;

  // A grant takes a tag and the read's lines at once, from what the TX share
  // held at the last edge
  assign alloc_ready = tag_offer && (pool_shown >= int'(alloc.lines));

  // Admissions take the chunks of their span, in ring order on each port. A
  // ring whose frames hold their cap lets later descriptors of other rings
  // go first.
  always @(posedge clk) begin
    if (rst_n && dut.admit_alloc) begin
      automatic int unsigned port = dut.alloc_port;
      automatic int          found = -1;
      foreach (admit_order[port][k]) begin
        if (admit_order[port][k].buffer == dut.alloc_desc.buffer &&
            admit_order[port][k].length == int'(dut.alloc_desc.length)) begin
          found = k;
          break;
        end
      end
      check(found >= 0, $sformatf(
            "port %0d admits buffer %h, which matches no waiting frame", port,
            dut.alloc_desc.buffer));
      if (found >= 0) begin
        automatic tx_frame f = admit_order[port][found];
        for (int k = 0; k < found; k++) begin
          // Frames aborted by a quiesce may have been refused
          check(admit_order[port][k].ring != f.ring || admit_order[port][k].may_abort,
                $sformatf("port %0d admits frame %0d of ring %0d before frame %0d", port, f.id,
                          f.ring, admit_order[port][k].id));
        end
        admit_order[port].delete(found);
        check(int'(dut.reserve_count) == (f.lines_spanned() + 3) / 4, $sformatf(
              "frame %0d spanning %0d lines takes %0d chunks",
              f.id,
              f.lines_spanned(),
              dut.reserve_count
              ));
        f.admitted = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_offer     <= 1'b0;
      rd_done_valid <= 1'b0;
    end else begin
      // Tag grants take their lines from the TX share
      if (alloc_valid && alloc_ready) begin
        check(!tags[alloc_tag].allocated, "tag granted twice");
        check(!alloc.reserved, "data read with the reservation flag");
        check(alloc.lines >= 1 && alloc.lines <= READ_LINES_MAX, "read line count out of range");
        tags[alloc_tag].allocated = 1'b1;
        tags[alloc_tag].issued    = 1'b0;
        tags[alloc_tag].done      = 1'b0;
        tags[alloc_tag].lines     = alloc.lines;
        tags[alloc_tag].func      = alloc.func;
        pool_free -= int'(alloc.lines);
        check(pool_free >= 0, "reads hold more lines than the TX share");
        if (CPL_TX_LINES - pool_free > peak_lines) peak_lines = CPL_TX_LINES - pool_free;
      end

      // Done events after a random latency
      rd_done_valid <= 1'b0;
      for (int i = 0; i < done_due.size(); i++) begin
        if (done_due[i].due <= cycle) begin
          automatic int unsigned t = done_due[i].tag;
          rd_done_valid <= 1'b1;
          rd_done <= '{
            tag: TAG_W'(t),
            status: done_due[i].status,
            first_qword: {
              host_byte(tags[t].phys + 7),
              host_byte(tags[t].phys + 6),
              host_byte(tags[t].phys + 5),
              host_byte(tags[t].phys + 4),
              host_byte(tags[t].phys + 3),
              host_byte(tags[t].phys + 2),
              host_byte(tags[t].phys + 1),
              host_byte(tags[t].phys)
            }
          };
          tags[t].done   = 1'b1;
          last_read_end[tags[t].func] = cycle;
          if (tags[t].f != null && tags[t].f == lost_frame && done_due[i].status == RD_TIMEOUT) begin
            lost_released = 1'b1;
          end
          tags[t].failed = (done_due[i].status != RD_OK);
          bytes_in_flight -= tags[t].length;
          if (tags[t].f != null) begin
            tags[t].f.reads_open--;
            if (tags[t].pin_slot >= 0) slot_reads_open[tags[t].pin_slot]--;
          end
          done_due.delete(i);
          break;
        end
      end

      if (tag_release_valid) begin
        automatic int unsigned t = tag_release;
        check(t < NUM_TAGS && tags[t].allocated && tags[t].done, $sformatf(
              "release of tag %0d before its done event", t));
        if (t < NUM_TAGS) begin
          check(tags[t].failed || tags[t].lines_read == tags[t].lines, $sformatf(
                "tag %0d released after %0d of its %0d lines were read",
                t,
                tags[t].lines_read,
                tags[t].lines
                ));
          tags[t].allocated  = 1'b0;
          tags[t].lines_read = 0;
          pool_free += int'(tags[t].lines);
        end
      end

      pool_shown <= pool_free;

      // Offer a free tag
      tag_offer  <= 1'b0;
      if (perf_test || $urandom_range(99) < 80) begin
        for (int tries = 0; tries < 16; tries++) begin
          automatic int unsigned t = $urandom_range(NUM_TAGS - 1);
          if (!tags[t].allocated && !(alloc_valid && alloc_ready && alloc_tag == TAG_W'(t))) begin
            tag_offer <= 1'b1;
            alloc_tag <= TAG_W'(t);
            break;
          end
        end
      end
    end
  end

  // Line reads, two cycles to the data
  logic        line_stage_valid;
  cpl_rd_req_t line_stage;

  always @(posedge clk) begin
    line_stage_valid  <= cpl_rd_valid;
    line_stage        <= cpl_rd;
    cpl_rd_data_valid <= line_stage_valid;
    if (rst_n && cpl_rd_valid) begin
      automatic int unsigned t = cpl_rd.tag;
      check(t < NUM_TAGS && tags[t].allocated && tags[t].done && tags[t].issued, $sformatf(
            "line read of tag %0d that holds no finished read", t));
      check(t < NUM_TAGS && int'(cpl_rd.line) * 64 < int'(tags[t].phys % 64 + tags[t].length),
            $sformatf("line %0d of tag %0d beyond its data", cpl_rd.line, t));
      check(t < NUM_TAGS && !tags[t].failed, $sformatf("line read of failed tag %0d", t));
      if (t < NUM_TAGS) tags[t].lines_read++;
    end
    // The tracker places a read's data at its address within 64-byte lines,
    // so the first line of a read that starts inside a line holds the data
    // from that byte on. Bytes of a line outside the read are left stale.
    if (line_stage_valid) begin
      automatic int unsigned t = line_stage.tag;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        automatic
        longint unsigned
        address = (t < NUM_TAGS) ?
          (tags[t].phys & ~64'd63) + 64'(line_stage.line) * 64 + 64'(b) : 0;
        if (t < NUM_TAGS && address >= tags[t].phys &&
            address < tags[t].phys + tags[t].length) begin
          cpl_rd_data[b*8+:8] <= host_byte(address);
        end else begin
          cpl_rd_data[b*8+:8] <= 8'($urandom);
        end
      end
    end else begin
      cpl_rd_data <= {16{32'hBAAD_F00D}};
    end
  end

  // ===========================================================================
  // Egress sink: read requests
  // ===========================================================================

  function automatic tx_frame frame_of_read(int unsigned func, longint unsigned phys);
    longint unsigned iova = translate(func, phys);
    foreach (all_frames[i]) begin
      tx_frame f = all_frames[i];
      if (f.func == func && f.admitted && !f.bad_length && iova >= f.buffer &&
          iova < f.buffer + f.length) begin
        return f;
      end
    end
    return null;
  endfunction

  // Egress withdraws a read of a function without Bus Master Enable, seen
  // through a register as egress does, and the tracker ends it 5 cycles later
  // with a done of RD_TIMEOUT. Only the withdraw runs model this.
  // It is kept in the process of the read port, because a process of its
  // own changes the random streams of the simulators.
  logic [NUM_FUNC-1:0] eg_blocked_q;

  always @(posedge clk) begin
    eg_blocked_q <= withdraw_test ? ~cfg_func_ctrl.bus_master : '0;
    if (!rst_n) begin
      eg_req_ready <= 1'b0;
    end else begin
      check(!eg_data_valid, "payload from a read source");
      if (eg_req_valid && eg_req_ready) begin
        automatic tx_frame         f = frame_of_read(eg_req.func, eg_req.addr);
        automatic int unsigned     t = eg_req.tag;
        automatic longint unsigned iova = translate(eg_req.func, eg_req.addr);
        automatic int unsigned     n = eg_req.byte_count;
        automatic timed_done_t     d;
        check(eg_req.kind == EG_MEM_RD, "request that is not a memory read");
        check(n >= 1 && n <= mrrs_limit(), $sformatf("read of %0d bytes", n));
        check(int'(eg_req.addr[11:0]) + int'(n) <= 4096, $sformatf(
              "read at %h of %0d bytes crosses 4 KB", eg_req.addr, n));
        check(!cfg_func_ctrl.quiesced[eg_req.func], "read after the function's quiesce point");
        check(t < NUM_TAGS && tags[t].allocated && !tags[t].issued, $sformatf(
              "read with tag %0d that was not granted", t));
        check(f != null, $sformatf("read at %h hits no admitted buffer", eg_req.addr));
        if (f != null && t < NUM_TAGS) begin
          check(iova == f.buffer + f.read_offset, $sformatf(
                "frame %0d read at offset %0d, expected %0d", f.id, iova - f.buffer, f.read_offset
                ));
          check(((iova + n) % mrrs_limit() == 0) || (iova + n == f.buffer + f.length), $sformatf(
                "frame %0d read ends at %h, not at an MRRS boundary", f.id, iova + n));
          check(tags[t].lines == int'(((eg_req.addr & 63) + n + 63) / 64), $sformatf(
                "tag %0d granted %0d lines for a read spanning %0d",
                t,
                tags[t].lines,
                ((eg_req.addr & 63) + n + 63) / 64
                ));
          check(tags[t].func == f.func, "tag granted for another function");
          tags[t].pin_slot = -1;
          if (f.func != 0) begin
            for (int k = 0; k < PIN_IDS; k++) begin
              if (slot_active[k] && slot_frame[k] == f && iova >= slot_start[k] &&
                  iova + n <= slot_end[k]) begin
                tags[t].pin_slot = k;
              end
            end
            check(tags[t].pin_slot >= 0, $sformatf(
                  "frame %0d read at %h outside its pinned pages", f.id, iova));
          end
          f.read_offset += n;
          f.reads_open++;
          tags[t].issued = 1'b1;
          tags[t].f      = f;
          tags[t].phys   = eg_req.addr;
          tags[t].length = n;
          if (tags[t].pin_slot >= 0) slot_reads_open[tags[t].pin_slot]++;
          bytes_in_flight += n;
          if (bytes_in_flight > peak_in_flight) peak_in_flight = bytes_in_flight;
          d.tag    = t;
          d.due    = cycle + $urandom_range(latency_max, latency_min);
          d.status = RD_OK;
          if (f.error_offset >= 0 && iova <= f.buffer + f.error_offset &&
              f.buffer + f.error_offset < iova + n) begin
            d.status = f.error_kind;
          end

          // Withdrawn read
          if (eg_blocked_q[eg_req.func]) begin
            d.due       = cycle + 5;
            d.status    = RD_TIMEOUT;
            f.withdrawn = 1'b1;
            withdrawn_reads++;
          end
          if (f == lost_frame && f.error_offset >= 0 && iova == f.buffer) begin
            d.due      = cycle + LOST_CYCLES;
            lost_start = cycle;
          end
          done_due.push_back(d);
        end
      end
      eg_req_ready <= perf_test || ($urandom_range(99) < ready_percent) ||
                      (withdraw_test && !(&cfg_func_ctrl.bus_master));
    end
  end

  // ===========================================================================
  // Translation model
  // ===========================================================================

  typedef struct {
    longint unsigned due;
    xlate_rsp_t      rsp;
  } timed_xlate_t;

  timed_xlate_t xlate_due[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      xl_req_ready <= 1'b0;
      xl_rsp_valid <= 1'b0;
    end else begin
      // A lookup without a pin warms a later page of the frame and gets no answer
      if (xl_req_valid && xl_req_ready && !xl_req.pin) begin
        automatic tx_frame f = frame_of_read(xl_req.func, translate(xl_req.func, xl_req.iova));
        check(xl_req.access == ACCESS_READ, "warming lookup for writing");
        check(f != null && xl_req.iova[11:0] == 12'd0 && xl_req.iova > f.buffer, $sformatf(
              "warming lookup at %h is not a later page of an admitted buffer", xl_req.iova));
        warm_lookups++;
      end
      if (xl_req_valid && xl_req_ready && xl_req.pin) begin
        automatic tx_frame      f = frame_of_read(xl_req.func, translate(xl_req.func, xl_req.iova));
        automatic timed_xlate_t t;
        check(xl_req.access == ACCESS_READ, "lookup for writing");
        check(xl_req.func != 0, "translation request for the PF");
        check(f != null, $sformatf("lookup at %h hits no admitted buffer", xl_req.iova));
        if (f != null) begin
          check(!slot_active[xl_req.ctx], $sformatf(
                "lookup on pin slot %0d already held", xl_req.ctx));
          check(f.pins_held < 4, $sformatf("frame %0d asks for a fifth pin", f.id));
          check(!f.look_failed, $sformatf("frame %0d looks up after a fault", f.id));
          check(xl_req.iova == f.buffer + f.look_offset, $sformatf(
                "frame %0d lookup at %h, next uncovered byte at %h",
                f.id,
                xl_req.iova,
                f.buffer + f.look_offset
                ));
          t.due     = cycle + $urandom_range(40, 1);
          t.rsp     = '0;
          t.rsp.ctx = xl_req.ctx;
          if (cfg_func_ctrl.quiesce_req[xl_req.func]) begin
            t.rsp.status  = XL_VF_DISABLED;
            f.look_failed = 1'b1;
          end else if (f.fault_lookup == int'(f.lookups)) begin
            t.rsp.status  = xlate_status_e'($urandom_range(5, 1));
            f.look_failed = 1'b1;
          end else begin
            t.rsp.status = XL_OK;
            t.rsp.phys_addr = translate(xl_req.func, xl_req.iova);
            t.rsp.bytes_to_end = f.large_pages ? 31'(22'h20_0000 - xl_req.iova[20:0]) :
                                                 31'(13'h1000 - xl_req.iova[11:0]);
            t.rsp.page_size = f.large_pages ? PAGE_2M : PAGE_4K;
            t.rsp.handle = pin_handle_t'($urandom);
            slot_active[xl_req.ctx] = 1'b1;
            slot_frame[xl_req.ctx] = f;
            slot_start[xl_req.ctx] = xl_req.iova;
            slot_end[xl_req.ctx] = xl_req.iova + t.rsp.bytes_to_end;
            slot_handle[xl_req.ctx] = t.rsp.handle;
            slot_reads_open[xl_req.ctx] = 0;
            f.pins_held++;
            f.look_offset = int'(xl_req.iova + t.rsp.bytes_to_end - f.buffer);
            if (f.look_offset > f.length) f.look_offset = f.length;
            begin
              automatic int unsigned held = 0;
              for (int k = 0; k < PIN_IDS; k++) held += slot_active[k];
              if (held > peak_pins) peak_pins = held;
            end
          end
          f.lookups++;
          xlate_due.push_back(t);
        end
      end

      xl_rsp_valid <= 1'b0;
      if (xlate_due.size() != 0) begin
        automatic int pick = $urandom_range(xlate_due.size() - 1);
        if (xlate_due[pick].due <= cycle) begin
          xl_rsp_valid <= 1'b1;
          xl_rsp       <= xlate_due[pick].rsp;
          xlate_due.delete(pick);
        end
      end
      xl_req_ready <= $urandom_range(99) < 75;

      // A pin is released only after the done events of its reads
      if (xl_release_valid) begin
        automatic int unsigned k = xl_release.ctx;
        check(slot_active[k] && slot_handle[k] == xl_release.handle, $sformatf(
              "release of pin slot %0d that holds no such pin", k));
        if (slot_active[k]) begin
          check(
            slot_reads_open[k] == 0, $sformatf(
            "frame %0d pin released with %0d reads not done", slot_frame[k].id, slot_reads_open[k]
            ));
          slot_active[k] = 1'b0;
          slot_frame[k].pins_held--;
        end
      end
    end
  end

  // ===========================================================================
  // Port sinks
  // ===========================================================================

  function automatic logic [7:0] frame_byte(tx_frame f, int unsigned offset);
    return host_byte(translate(f.func, f.buffer + offset));
  endfunction

  int line_credit[2];

  for (genvar p = 0; p < 2; p++) begin : g_sink
    logic [7:0] bytes    [$];
    bit         in_frame;

    always @(posedge clk) begin
      if (!rst_n) begin
        port_ready[p] <= 1'b0;
        in_frame = 1'b0;
      end else begin
        if (in_frame) begin
          check(port_valid[p], $sformatf("port %0d gap inside a frame", p));
        end
        if (port_valid[p] && port_ready[p]) begin
          automatic int unsigned valid_bytes = 0;
          check(!port_beat[p].user, "abort flag set");
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (port_beat[p].keep[b]) begin
              check(valid_bytes == b, $sformatf("port %0d keep not contiguous", p));
              valid_bytes++;
              bytes.push_back(port_beat[p].data[b*8+:8]);
            end
          end
          check(port_beat[p].last || valid_bytes == BEAT_BYTES, $sformatf(
                "port %0d partial beat before the last", p));
          in_frame = !port_beat[p].last;
          if (port_beat[p].last) begin
            automatic bit matched = 1'b0;
            // The frame must be the oldest unsent frame of some ring
            for (int r = 128; r < NUM_RINGS && !matched; r++) begin
              for (int k = 0; k < ring_queue[r].size(); k++) begin
                automatic tx_frame f = ring_queue[r][k];
                automatic bit      same;
                if (f.expect_status != DESC_ST_OK && !f.may_abort) continue;
                // An aborted frame reports failure and never leaves. A frame
                // reported sent may still be in the port queue.
                if (f.done_seen && f.may_abort && f.done_status != DESC_ST_OK) continue;
                same = (f.port == p) && (f.length == bytes.size());
                for (int i = 0; i < bytes.size() && same; i++) begin
                  if (bytes[i] !== frame_byte(f, i)) same = 1'b0;
                end
                if (same) begin
                  matched = 1'b1;
                  f.sent  = 1'b1;
                  frames_sent++;
                  ring_sent[f.ring]++;
                  // Later frames of the ring wait for the lost one, the other
                  // rings go on
                  if (lost_frame != null && f.ring == LOST_RING && f.id > lost_frame.id) begin
                    check(lost_released, $sformatf(
                          "frame %0d of ring %0d sent before its ring's lost read ended", f.id,
                          f.ring));
                  end
                  if (lost_frame != null && f.ring != LOST_RING && lost_start != 0 &&
                      cycle >= lost_start + LOST_SETTLE && cycle < lost_start + LOST_CYCLES) begin
                    lost_other_bytes += f.length;
                  end
                  ring_queue[r].delete(k);
                end
                // Only an aborted frame may be passed over
                if (!f.may_abort || same) break;
              end
            end
            check(matched, $sformatf(
                  "port %0d frame of %0d bytes matches no ring head", p, bytes.size()));
            if (!matched) begin
              foreach (all_frames[i]) begin
                automatic tx_frame     f = all_frames[i];
                automatic int unsigned first_bad = bytes.size();
                if (f.length != bytes.size() || f.port != p) continue;
                for (int j = 0; j < bytes.size(); j++) begin
                  if (bytes[j] !== frame_byte(f, j)) begin
                    first_bad = j;
                    break;
                  end
                end
                $display("  candidate frame %0d ring %0d buffer %h: first differing byte %0d",
                         f.id, f.ring, f.buffer, first_bad);
                foreach (ring_queue[f.ring][k]) begin
                  automatic tx_frame o = ring_queue[f.ring][k];
                  $display(
                    "    ring %0d entry %0d: frame %0d status %0d done %0d abort %0d sent %0d",
                    f.ring, k, o.id, o.expect_status, o.done_seen, o.may_abort, o.sent);
                end
              end
            end
            bytes.delete();
          end
        end
        // At line rate the MAC takes 250 bytes in 9 cycles with 20 bytes of
        // preamble and gap after each frame, counted in ninths of a byte
        if (line_test) begin
          if (port_valid[p] && port_ready[p]) begin
            for (int b = 0; b < BEAT_BYTES; b++) line_credit[p] -= 9 * int'(port_beat[p].keep[b]);
            if (port_beat[p].last) line_credit[p] -= 9 * 20;
          end
          line_credit[p] += 250;
          if (line_credit[p] > 500) line_credit[p] = 500;
        end
        port_ready[p] <= (perf_test || ring_test || lost_test || ($urandom_range(
          99
        ) < ready_percent)) && !(holdoff_active && p == 0) && !(quiesce_hold_active && p == 0) &&
            (!line_test || line_credit[p] > 0);
      end
    end
  end

  // ===========================================================================
  // Rate measurement
  // ===========================================================================

  // Frame data counted at the ports, reads in flight sampled every cycle, over
  // the middle 80% of the frames of a run
  localparam real CLOCK_GHZ = 0.45;
  localparam longint unsigned RING_WINDOW = 20_000;

  longint unsigned port_bytes         [        2];
  longint unsigned window_bytes_start;
  longint unsigned window_bytes_end;
  longint unsigned window_frames_start;
  longint unsigned window_frames_end;
  longint unsigned window_cycle_start;
  longint unsigned window_cycle_end;
  longint unsigned inflight_sum;
  longint unsigned holdoff_mark       [        3];
  int unsigned     ring_sent          [NUM_RINGS];
  int unsigned     ring_window_sent   [NUM_RINGS];
  longint unsigned ring_window_end;
  int unsigned     ring_windows;
  bit              window_open;
  bit              window_done;

  // Occupancy of the shared TX resources over the rate window, to tell which
  // of them runs out
  longint unsigned use_sum [4];
  longint unsigned use_full[4];

  always @(posedge clk) begin
    if (rst_n && window_open) begin
      automatic int unsigned used[4];
      automatic bit          full[4];
      used[0] = $bits(dut.ctx_free) - $countones(dut.ctx_free);
      used[1] = $countones(dut.u_read.pin_busy_q);
      used[2] = dut.u_read.tags_used_q;
      used[3] = dut.u_read.lines_used_q;
      full[0] = (dut.ctx_free == '0);
      full[1] = (dut.u_read.pin_busy_q == '1);
      full[2] = (used[2] >= CPL_TX_TAGS);
      full[3] = (used[3] + READ_LINES_MAX > CPL_TX_LINES);
      for (int r = 0; r < 4; r++) begin
        use_sum[r] += used[r];
        use_full[r] += full[r];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && configured) begin
      for (int q = 0; q < 2; q++) begin
        if (port_valid[q] && port_ready[q]) begin
          for (int b = 0; b < BEAT_BYTES; b++) port_bytes[q] += port_beat[q].keep[b];
        end
      end
      if (!window_open && !window_done && frames_sent >= desc_target / 10) begin
        window_open        = 1'b1;
        window_cycle_start = cycle;
        window_bytes_start = port_bytes[0] + port_bytes[1];
        window_frames_start = frames_sent;
      end
      if (window_open) begin
        inflight_sum += bytes_in_flight;
        if (frames_sent >= desc_target * 9 / 10) begin
          window_open      = 1'b0;
          window_done      = 1'b1;
          window_cycle_end = cycle;
          window_bytes_end = port_bytes[0] + port_bytes[1];
          window_frames_end = frames_sent;
        end
      end

      // Port 0 held off for 50 us in the middle of the run
      if (holdoff_test) begin
        if (cycle == holdoff_start - holdoff_cycles) holdoff_mark[0] = port_bytes[1];
        if (cycle == holdoff_start) begin
          holdoff_mark[1] = port_bytes[1];
          holdoff_active  = 1'b1;
        end
        if (cycle == holdoff_start + holdoff_cycles) begin
          holdoff_mark[2] = port_bytes[1];
          holdoff_active  = 1'b0;
        end
      end

      // Every ring completes a frame in every window once traffic runs
      if (ring_test && cycle == ring_window_end) begin
        if (descs_made < desc_target) begin
          for (int r = 128; r < NUM_RINGS; r++) begin
            if (r == 136 || r == 137 || r == 138 || r == 139 || r == 144 || r == 145 ||
                r == 146 || r == 147) begin
              check(ring_sent[r] > ring_window_sent[r], $sformatf(
                    "ring %0d sent no frame in cycles %0d to %0d",
                    r,
                    ring_window_end - RING_WINDOW,
                    ring_window_end
                    ));
            end
          end
          ring_windows++;
        end
        ring_window_sent = ring_sent;
        ring_window_end += RING_WINDOW;
      end
    end
  end

  // ===========================================================================
  // Count events
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      count_ready <= 1'b0;
    end else begin
      if (count_valid && count_ready) begin
        if (expected_counts[count.func][count.counter] > 0) begin
          expected_counts[count.func][count.counter]--;
          checks++;
        end else begin
          check(flex_counts[count.func] > 0, $sformatf(
                "count of func %0d counter %0d not expected", count.func, count.counter));
          if (flex_counts[count.func] > 0) flex_counts[count.func]--;
        end
      end
      count_ready <= perf_test || ($urandom_range(99) < ready_percent);
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_write(int unsigned offset, longint unsigned value);
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req = '{
      write: 1'b1,
      func: '0,
      vf_bar: 1'b0,
      offset: 20'(offset),
      byte_enable: 8'hFF,
      wdata: value
    };
    @(negedge clk);
    reg_req_valid = 1'b0;
  endtask

  task automatic reg_read(int unsigned offset, longint unsigned expected);
    int unsigned waited = 0;
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req = '{
      write: 1'b0,
      func: '0,
      vf_bar: 1'b0,
      offset: 20'(offset),
      byte_enable: 8'hFF,
      wdata: '0
    };
    @(negedge clk);
    reg_req_valid = 1'b0;
    while (!reg_rsp_valid && waited < REG_READ_MAX_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(reg_rsp_valid, $sformatf("no read response for offset %h", offset));
    check(reg_rsp.rdata == expected, $sformatf(
          "offset %h reads %h, expected %h", offset, reg_rsp.rdata, expected));
    @(negedge clk);
    check(!reg_rsp_valid, "second read response");
  endtask

  // ===========================================================================
  // Quiesce and reset of one function
  // ===========================================================================

  task automatic quiesce_function(int unsigned func);
    int unsigned waited = 0;
    quiesce_active = 1'b1;
    @(negedge clk);
    foreach (all_frames[i]) begin
      tx_frame f = all_frames[i];
      if (f.func == func && !f.done_seen && !f.may_abort) begin
        if (!f.may_abort) begin
          expected_counts[f.func][(f.expect_status==DESC_ST_OK)?CNT_TX_SENT : CNT_TX_ERROR]--;
        end
        f.may_abort = 1'b1;
        flex_counts[func]++;
      end
    end
    cfg_func_ctrl.quiesce_req[func] = 1'b1;
    quiesce_start = cycle;
    while (!quiesce_ack[func] && waited < 50000) begin
      @(negedge clk);
      waited++;
    end
    check(quiesce_ack[func], "no quiesce acknowledge");
    quiesce_acked = cycle;
    foreach (all_frames[i]) begin
      if (all_frames[i].func == func) begin
        check(all_frames[i].pins_held == 0, $sformatf(
              "frame %0d pinned at the acknowledge", all_frames[i].id));
      end
    end
    cfg_func_ctrl.quiesced[func] = 1'b1;
    waited                       = 0;
    while (done_due.size() != 0 && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    cfg_func_ctrl.reset_req[func] = 1'b1;
    waited                        = 0;
    while (!reset_ack[func] && waited < 2048) begin
      @(negedge clk);
      waited++;
    end
    check(reset_ack[func], "no reset acknowledge");
    cfg_func_ctrl.quiesce_req[func] = 1'b0;
    cfg_func_ctrl.quiesced[func]    = 1'b0;
    cfg_func_ctrl.reset_req[func]   = 1'b0;
    repeat (3) @(negedge clk);
    check(!quiesce_ack[func] && !reset_ack[func], "acknowledges held after the requests fell");
    quiesce_active = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always @(posedge clk) cycle <= cycle + 1;

  // Descriptors parked behind a ring that holds its cap
  always @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      if (rst_n && int'(dut.u_admit.park_count[q]) > peak_parked[q]) begin
        peak_parked[q] = dut.u_admit.park_count[q];
      end
    end
  end

  initial begin
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    descs_made      = 0;
    descs_done      = 0;
    buffer_window   = 1;
    configured      = 1'b0;
    pool_free       = CPL_TX_LINES;
    peak_lines      = 0;
    desc_target     = 500;
    ready_percent   = 70;
    latency_min     = 20;
    latency_max     = 400;
    watchdog_cycles = 3_000_000;
    void'($value$plusargs("descs=%d", desc_target));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    mrrs_bytes = $test$plusargs("mrrs256") ? 256 : 512;
    void'($value$plusargs("mrrs=%d", mrrs_bytes));
    odd_test     = $test$plusargs("odd");
    short_test   = $test$plusargs("short");
    withdraw_test = $test$plusargs("withdraw");
    withdrawn_error_test = $test$plusargs("withdrawn_error");
    withdrawn_reads = 0;
    quiesce_test = $test$plusargs("quiesce");
    quiesce_hold_test = $test$plusargs("quiesce_hold");
    one_ring_test = $test$plusargs("one_ring");
    peak_parked = '{0, 0};
    quiesce_hold_active = 1'b0;
    foreach (last_read_end[f]) last_read_end[f] = 0;
    perf_test    = $test$plusargs("perf");
    line_test    = $test$plusargs("line");
    cross_test   = $test$plusargs("cross");
    lost_test    = $test$plusargs("lost");
    lost_frame   = null;
    lost_start   = 0;
    lost_released = 1'b0;
    lost_other_bytes = 0;
    line_credit  = '{0, 0};
    jumbo_only   = $test$plusargs("jumbo");
    holdoff_test = $test$plusargs("holdoff");
    ring_test    = $test$plusargs("rings");
    frame_size   = 1500;
    void'($value$plusargs("size=%d", frame_size));
    holdoff_active  = 1'b0;
    holdoff_cycles  = 22_500;
    holdoff_start   = 45_000;
    ring_turn       = 0;
    perf_turn       = 0;
    ring_windows    = 0;
    ring_window_end = 2 * RING_WINDOW;
    window_open     = 1'b0;
    window_done     = 1'b0;
    inflight_sum    = 0;
    port_bytes      = '{0, 0};
    foreach (ring_sent[r]) ring_sent[r] = 0;
    foreach (ring_window_sent[r]) ring_window_sent[r] = 0;
    foreach (slot_frame[i]) slot_frame[i] = null;
    foreach (slot_active[i]) slot_active[i] = 1'b0;
    peak_pins    = 0;
    warm_lookups = 0;
    for (int f = 0; f < NUM_FUNC; f++) func_port[f] = 1'(f % 2);
    cfg_func_ctrl = '0;
    cfg_func_ctrl.enable = '1;
    cfg_func_ctrl.bus_master = '1;
    cfg_func_ctrl.mps = MPS_256;
    cfg_func_ctrl.mrrs = (mrrs_bytes == 128) ? MRRS_128 : (mrrs_bytes == 256) ? MRRS_256 : MRRS_512;
    reg_req_valid = 1'b0;
    reg_req = '0;
    desc_valid = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Function ports
    reg_read(32'h98000 + 3 * 8, 0);
    for (int f = 0; f < FUNCS; f++) reg_write(32'h98000 + f * 8, func_port[f]);
    reg_read(32'h98000 + 3 * 8, 1);
    reg_read(32'h98000 + 70 * 8, 0);
    configured = 1'b1;

    fork
      begin
        if (quiesce_test) begin
          wait (descs_made > desc_target / 3);
          // Port 0 held off until its buffer and queue are full, and the
          // function quiesced while its frames wait there
          if (quiesce_hold_test) begin
            automatic int unsigned queued = 0;
            quiesce_hold_active = 1'b1;
            repeat (QUIESCE_HOLD_FILL) @(negedge clk);
            foreach (all_frames[i]) begin
              if (all_frames[i].func == QUIESCE_FUNC && all_frames[i].admitted &&
                  !all_frames[i].done_seen) begin
                queued++;
              end
            end
            $display("quiesce in a held port: %0d frames of function %0d admitted and waiting, %0d chunks free on port 0",
                     queued, QUIESCE_FUNC, dut.free_count[0]);
            check(queued >= 2, "fewer than two frames of the function wait in the held port");
            check(dut.free_count[0] < 40, "port 0 buffer not filled by the hold");
          end
          quiesce_function(QUIESCE_FUNC);
          if (quiesce_hold_test) begin
            automatic longint unsigned from = (last_read_end[QUIESCE_FUNC] > quiesce_start) ?
                                              last_read_end[QUIESCE_FUNC] : quiesce_start;
            $display("quiesce in a held port: acknowledge %0d cycles after the request, %0d after the later of the request and the function's last read end",
                     quiesce_acked - quiesce_start, quiesce_acked - from);
            check(quiesce_acked - from <= 2048, $sformatf(
                  "quiesce acknowledged %0d cycles after the function's last read end, over the reset bound",
                  quiesce_acked - from));
            repeat (QUIESCE_HOLD_AFTER) @(negedge clk);
            quiesce_hold_active = 1'b0;
          end
        end
      end
      begin
        while ((descs_done < desc_target || descs_made < desc_target) &&
               cycle < watchdog_cycles) begin
          @(negedge clk);
        end
      end
    join
    // Frames reported done may still be draining from the port queues
    begin
      automatic int unsigned waited = 0;
      automatic bit          pending = 1'b1;
      while (pending && waited < 50000) begin
        pending = 1'b0;
        foreach (all_frames[i]) begin
          if (all_frames[i].expect_status == DESC_ST_OK && !all_frames[i].may_abort &&
              !all_frames[i].sent) begin
            pending = 1'b1;
          end
        end
        @(negedge clk);
        waited++;
      end
    end
    repeat (300) @(negedge clk);

    check(cycle < watchdog_cycles, $sformatf(
          "watchdog: %0d of %0d descriptors done after %0d cycles", descs_done, desc_target, cycle
          ));
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        check(expected_counts[f][c] == 0, $sformatf(
              "func %0d counter %0d: %0d events missing", f, c, expected_counts[f][c]));
      end
    end
    foreach (all_frames[i]) begin
      automatic tx_frame f = all_frames[i];
      check(f.done_seen, $sformatf("frame %0d has no report", f.id));
      if (f.expect_status == DESC_ST_OK && !f.may_abort) begin
        check(f.sent, $sformatf("frame %0d was not sent", f.id));
      end
      check(f.pins_held == 0, $sformatf("frame %0d still pinned", f.id));
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      check(!tags[t].allocated, $sformatf("tag %0d never released", t));
    end
    check(pool_free == CPL_TX_LINES, $sformatf(
          "%0d of %0d TX lines free at the end", pool_free, CPL_TX_LINES));
    for (int q = 0; q < 2; q++) begin
      check(dut.free_count[q] == CHUNKS, $sformatf(
            "port %0d: %0d of %0d chunks free at the end", q, dut.free_count[q], CHUNKS));
    end
    for (int q = 0; q < 2; q++) begin
      for (int i = 0; i < admit_order[q].size(); i++) begin
        check(admit_order[q][i].may_abort, $sformatf(
              "frame %0d never admitted", admit_order[q][i].id));
      end
    end

    if (quiesce_test) begin
      reg_write(32'h98000 + 4 * 8, 1);
      cfg_func_ctrl.reset_req = '1;
      repeat (3) @(negedge clk);
      cfg_func_ctrl.reset_req = '0;
      reg_read(32'h98000 + 4 * 8, 0);
    end

    $display(
      "descriptors %0d, sent %0d, failed %0d, peak reads in flight %0d bytes, peak lines held %0d, peak pins %0d, warming lookups %0d",
      descs_made, frames_sent, errors_seen, peak_in_flight, peak_lines, peak_pins, warm_lookups);
    if (perf_test && window_done) begin
      automatic longint unsigned cycles = window_cycle_end - window_cycle_start;
      automatic longint unsigned frames = window_frames_end - window_frames_start;
      automatic
      real
      rate = real'(window_bytes_end - window_bytes_start) / real'(cycles) * CLOCK_GHZ;
      automatic real mean = real'(inflight_sum) / real'(cycles);
      automatic real mpps = real'(frames) / real'(cycles) * CLOCK_GHZ * 1000.0;
      $display(
        "frames of %0d bytes: %0.2f GB/s over %0d cycles, reads in flight peak %0d mean %0.0f bytes",
        frame_size, rate, cycles, peak_in_flight, mean);
      $display("frames of %0d bytes: %0d frames measured, %0.3f Mpps", frame_size, frames, mpps);
      $display(
        "occupancy: contexts %0.1f of %0d (all taken %0.1f%%), pins %0.1f of %0d (%0.1f%%), tags %0.1f of %0d (%0.1f%%), lines %0.1f of %0d (short %0.1f%%)",
        real'(use_sum[0]) / real'(cycles), $bits(dut.ctx_free),
        100.0 * real'(use_full[0]) / real'(cycles), real'(use_sum[1]) / real'(cycles),
        $bits(dut.u_read.pin_busy_q), 100.0 * real'(use_full[1]) / real'(cycles),
        real'(use_sum[2]) / real'(cycles), CPL_TX_TAGS, 100.0 * real'(use_full[2]) / real'(cycles),
        real'(use_sum[3]) / real'(cycles), CPL_TX_LINES,
        100.0 * real'(use_full[3]) / real'(cycles));
      if (line_test && !lost_test) begin
        // Line rate of 100 GbE with 20 bytes of preamble and gap per frame
        automatic real target = 12.5 * real'(frame_size) / real'(frame_size + 20);
        $display("frames of %0d bytes: %0.2f GB/s against %0.2f GB/s of line rate (%0.1f%%)",
                 frame_size, rate, target, 100.0 * rate / target);
        check(rate >= 0.99 * target, $sformatf(
              "frame data rate %0.2f GB/s, below 99%% of line rate %0.2f GB/s", rate, target));
      end else if (!holdoff_test && !lost_test) begin
        check(rate >= 12.5, $sformatf("frame data rate %0.2f GB/s, below 12.5 GB/s", rate));
        check(peak_in_flight >= 12500, "fewer than 12.5 KB of reads in flight at the peak");
      end
    end
    if (lost_test) begin
      automatic real other = real'(lost_other_bytes) / real'(LOST_CYCLES - LOST_SETTLE) *
                             CLOCK_GHZ;
      automatic real target = 12.5 * real'(frame_size) / real'(frame_size + 20);
      $display("lost read: other rings %0.2f GB/s while ring %0d waited, line rate %0.2f GB/s",
               other, LOST_RING, target);
      $display("lost read: at most %0d descriptors parked on port 0", peak_parked[0]);
      check(lost_frame != null && lost_start != 0 && lost_released, "lost read never issued");
      check(lost_frame != null && lost_frame.done_seen &&
            lost_frame.done_status == DESC_ST_READ_ERROR, "lost frame not written back as failed");
      check(other >= 0.9 * target, $sformatf(
            "other rings sent %0.2f GB/s while one ring waited", other));
    end
    check(!perf_test || window_done, "rate window never closed");
    if (holdoff_test) begin
      automatic
      real
      rate_before = real'(holdoff_mark[1] - holdoff_mark[0]) / real'(holdoff_cycles) * CLOCK_GHZ;
      automatic
      real
      rate_during = real'(holdoff_mark[2] - holdoff_mark[1]) / real'(holdoff_cycles) * CLOCK_GHZ;
      $display("port 1: %0.2f GB/s before port 0 is held off, %0.2f GB/s during", rate_before,
               rate_during);
      check(holdoff_mark[2] != 0 && rate_before > 0.0, "hold-off window not reached");
      check(rate_during >= 0.95 * rate_before, "port 1 slowed while port 0 was held off");
    end
    // Every byte offset in a line is sent, within a page and across pages
    if (odd_test) begin
      automatic int unsigned crossing[64];
      automatic int unsigned one_page[64];
      foreach (all_frames[i]) begin
        automatic tx_frame f = all_frames[i];
        if (f.sent && f.page_count() > 1) crossing[f.buffer%64]++;
        if (f.sent && f.page_count() == 1) one_page[f.buffer%64]++;
      end
      for (int b = 0; b < 64; b++) begin
        check(
          crossing[b] != 0 && one_page[b] != 0, $sformatf(
          "offset %0d: %0d frames sent across pages, %0d within one", b, crossing[b], one_page[b]));
      end
    end
    if (withdrawn_error_test) begin
      automatic int unsigned withdrawn_frames = 0;
      automatic int unsigned failed_frames = 0;
      foreach (all_frames[i]) begin
        automatic tx_frame f = all_frames[i];
        if (f.error_offset >= 0 && f.done_seen && f.error_kind == RD_WITHDRAWN &&
            f.done_status == DESC_ST_XLATE) begin
          withdrawn_frames++;
        end
        if (f.error_offset >= 0 && f.done_seen && f.error_kind != RD_WITHDRAWN &&
            f.done_status == DESC_ST_READ_ERROR) begin
          failed_frames++;
        end
      end
      $display("withdrawn reads: %0d frames ended with status 2, %0d failed reads with status 3",
               withdrawn_frames, failed_frames);
      check(withdrawn_frames > 0 && failed_frames > 0,
            "no frame with a withdrawn read or no frame with a failed read was written back");
    end
    if (ring_test) begin
      $display("ring run: %0d windows of %0d cycles checked", ring_windows, RING_WINDOW);
      check(ring_windows >= 3, "fewer than three ring windows checked");
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
