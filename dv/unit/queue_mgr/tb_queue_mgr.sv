// =============================================================================
// tb_queue_mgr.sv : rings, hand-out, writeback and resets of the queue manager
// =============================================================================

package tb_queue_mgr_pkg;
  import hep_pkg::*;

  // ===========================================================================
  // Host memory
  // ===========================================================================

  class host_memory;
    logic [7:0] bytes[logic [63:0]];

    function logic [7:0] read_byte(logic [63:0] addr);
      return bytes.exists(addr) ? bytes[addr] : 8'h00;
    endfunction

    function void write_byte(logic [63:0] addr, logic [7:0] value);
      bytes[addr] = value;
    endfunction

    function logic [63:0] read_qword(logic [63:0] addr);
      logic [63:0] value;
      for (int b = 0; b < 8; b++) value[b*8+:8] = read_byte(addr + 64'(b));
      return value;
    endfunction

    function void write_qword(logic [63:0] addr, logic [63:0] value);
      for (int b = 0; b < 8; b++) write_byte(addr + 64'(b), value[b*8+:8]);
    endfunction

    function logic [511:0] read_line(logic [63:0] addr);
      logic [511:0] line;
      for (int b = 0; b < 64; b++) line[b*8+:8] = read_byte(addr + 64'(b));
      return line;
    endfunction
  endclass

  // ===========================================================================
  // Ring model
  // ===========================================================================
  // What software and the DMA models know of each ring, kept from the
  // specification: posted descriptors, the next hand-out index, reported
  // completions and the written-back head.

  class ring_model;
    bit            enabled;
    bit            stopped;
    bit            irq_enable;
    int            vector;
    int            func;
    int            local_queue;
    int            size_log;
    logic   [63:0] base;
    int            tail;
    int            handout;
    int            head;
    int            wb_next;
    longint        tail_time;
    logic   [63:0] buffer[int];
    logic   [15:0] length[int];
    bit            reported[int];
    logic   [15:0] done_length[int];
    logic   [ 7:0] done_status[int];
    longint        done_time[int];
    int            posted_total;
    int            handed_total;
    int            written_total;

    function int size();
      return 1 << size_log;
    endfunction

    function int mask(int value);
      return value & (size() - 1);
    endfunction

    function int free_slots();
      return size() - 1 - mask(tail - head);
    endfunction

    function int pending_handout();
      return mask(tail - handout);
    endfunction

    function void clear();
      tail    = 0;
      handout = 0;
      head    = 0;
      wb_next = 0;
      stopped = 0;
      buffer.delete();
      length.delete();
      reported.delete();
      done_length.delete();
      done_status.delete();
      done_time.delete();
    endfunction
  endclass

endpackage

module tb_queue_mgr
  import hep_pkg::*;
  import tb_queue_mgr_pkg::*;
#(
  parameter int PAIRS       = NUM_QUEUE_PAIRS,
  parameter int POOL_CHUNKS = hep_queue_mgr_pkg::CHUNKS
);

  // ===========================================================================
  // Clock, reset, design
  // ===========================================================================

  localparam int NUM_CTX = 16;
  localparam int FIRST_TAG = 80;
  localparam int TAGS_MAX = 48;
  localparam logic [63:0] VF_MEM_OFFSET = 64'h0000_0400_0000_0000;

  logic                          clk = 1'b0;
  logic                          rst_n;
  func_ctrl_t                    cfg_func_ctrl;
  logic           [NUM_FUNC-1:0] quiesce_ack;
  logic           [NUM_FUNC-1:0] reset_ack;
  logic                          eg_wb_valid;
  egress_req_t                   eg_wb;
  logic                          eg_wb_ready;
  logic                          eg_rd_valid;
  egress_req_t                   eg_rd;
  logic                          eg_rd_ready;
  logic                          eg_rd_taken;
  logic                          eg_data_valid;
  egress_data_t                  eg_data;
  logic                          eg_data_ready;
  logic                          alloc_valid;
  tag_alloc_req_t                alloc;
  logic                          alloc_ready;
  logic           [   TAG_W-1:0] alloc_tag;
  logic                          done_valid;
  read_done_t                    done;
  logic                          rd_valid;
  cpl_rd_req_t                   rd;
  logic                          rd_data_valid;
  logic           [  DATA_W-1:0] rd_data;
  logic                          release_valid;
  logic           [   TAG_W-1:0] release_tag;
  logic                          xl_req_valid;
  xlate_req_t                    xl_req;
  logic                          xl_req_ready;
  logic                          xl_rsp_valid;
  xlate_rsp_t                    xl_rsp;
  logic                          xl_release_valid;
  pin_release_t                  xl_release;
  logic                          desc_req_valid;
  desc_req_t                     desc_req;
  logic                          desc_req_ready;
  logic                          desc_rsp_valid;
  desc_rsp_t                     desc_rsp;
  logic                          rx_done_valid;
  desc_done_t                    rx_done;
  logic                          rx_done_ready;
  logic                          tx_desc_valid;
  tx_desc_t                      tx_desc;
  logic                          tx_desc_ready;
  logic           [NUM_FUNC-1:0] tx_hold;
  logic                          tx_done_valid;
  desc_done_t                    tx_done;
  logic                          tx_done_ready;
  logic                          irq_valid;
  irq_event_t                    irq_event;
  logic                          irq_ready;
  reg_req_t                      reg_req;
  logic                          reg_req_valid;
  logic                          reg_rsp_valid;
  reg_rsp_t                      reg_rsp;
  logic                          count_valid;
  count_batch_t                  count;
  logic                          count_ready;

  always #2 clk = ~clk;

  hep_queue_mgr #(
    .PAIRS      (PAIRS),
    .POOL_CHUNKS(POOL_CHUNKS)
  ) dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cfg_func_ctrl            (cfg_func_ctrl),
    .qmgr_cfg_quiesce_ack     (quiesce_ack),
    .qmgr_cfg_reset_ack       (reset_ack),
    .qmgr_tlptx_wb_valid      (eg_wb_valid),
    .qmgr_tlptx_wb            (eg_wb),
    .tlptx_qmgr_wb_ready      (eg_wb_ready),
    .qmgr_tlptx_wb_data_valid (eg_data_valid),
    .qmgr_tlptx_wb_data       (eg_data),
    .tlptx_qmgr_wb_data_ready (eg_data_ready),
    .qmgr_tlptx_rd_valid      (eg_rd_valid),
    .qmgr_tlptx_rd            (eg_rd),
    .tlptx_qmgr_rd_ready      (eg_rd_taken),
    .qmgr_cpl_alloc_valid     (alloc_valid),
    .qmgr_cpl_alloc           (alloc),
    .cpl_qmgr_alloc_ready     (alloc_ready),
    .cpl_qmgr_alloc_tag       (alloc_tag),
    .cpl_qmgr_done_valid      (done_valid),
    .cpl_qmgr_done            (done),
    .qmgr_cpl_rd_valid        (rd_valid),
    .qmgr_cpl_rd              (rd),
    .cpl_qmgr_rd_data_valid   (rd_data_valid),
    .cpl_qmgr_rd_data         (rd_data),
    .qmgr_cpl_release_valid   (release_valid),
    .qmgr_cpl_release_tag     (release_tag),
    .qmgr_xlate_req_valid     (xl_req_valid),
    .qmgr_xlate_req           (xl_req),
    .xlate_qmgr_req_ready     (xl_req_ready),
    .xlate_qmgr_rsp_valid     (xl_rsp_valid),
    .xlate_qmgr_rsp           (xl_rsp),
    .qmgr_xlate_release_valid (xl_release_valid),
    .qmgr_xlate_release       (xl_release),
    .dmarx_qmgr_desc_req_valid(desc_req_valid),
    .dmarx_qmgr_desc_req      (desc_req),
    .qmgr_dmarx_desc_req_ready(desc_req_ready),
    .qmgr_dmarx_desc_rsp_valid(desc_rsp_valid),
    .qmgr_dmarx_desc_rsp      (desc_rsp),
    .dmarx_qmgr_done_valid    (rx_done_valid),
    .dmarx_qmgr_done          (rx_done),
    .qmgr_dmarx_done_ready    (rx_done_ready),
    .qmgr_dmatx_desc_valid    (tx_desc_valid),
    .qmgr_dmatx_desc          (tx_desc),
    .dmatx_qmgr_desc_ready    (tx_desc_ready),
    .dmatx_qmgr_func_hold     (tx_hold),
    .dmatx_qmgr_done_valid    (tx_done_valid),
    .dmatx_qmgr_done          (tx_done),
    .qmgr_dmatx_done_ready    (tx_done_ready),
    .qmgr_irq_event_valid     (irq_valid),
    .qmgr_irq_event           (irq_event),
    .irq_qmgr_event_ready     (irq_ready),
    .qmgr_stats_count_valid   (count_valid),
    .qmgr_stats_count         (count),
    .stats_qmgr_count_ready   (count_ready),
    .mmio_reg_req             (reg_req),
    .mmio_reg_req_valid       (reg_req_valid),
    .reg_mmio_rsp_valid       (reg_rsp_valid),
    .reg_mmio_rsp             (reg_rsp)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  host_memory memory = new();
  ring_model  rings            [NUM_RINGS];

  longint     cycle;
  int         checks;
  int         errors;
  int         ready_pct;
  int         latency_max;
  int         latency_min;
  int         done_latency_max;
  int         slow_funcs;
  int         slow_latency;
  int         read_error_ring;
  int         fault_ring;
  int         wb_fault_ring;
  xlate_status_e wb_fault_status;
  bit         rx_run;
  bit         tx_run;
  int         tx_func_pushes   [ NUM_FUNC];
  int         tx_held_pushes   [ NUM_FUNC];
  bit         func_stopped     [ NUM_FUNC];
  int         mrd_count        [NUM_RINGS];
  int         reread_count     [NUM_RINGS];
  longint     error_time       [NUM_RINGS];
  int         irq_expected     [ NUM_FUNC] [PF_VECTORS];
  int         irq_frames       [ NUM_FUNC] [PF_VECTORS];
  int         irq_seen;
  longint     count_seen        [NUM_FUNC] [NUM_COUNTERS];
  longint     count_total       [NUM_FUNC];
  longint     reported_ok       [NUM_FUNC];
  longint     reported_ok_ring  [NUM_RINGS];
  longint     delivered_expected[NUM_FUNC];
  longint     irq_count_due     [NUM_FUNC] [PF_VECTORS] [$];
  bit         irq_count_check;
  int         prefetch_count;
  bit         prefetched       [longint];
  longint     pages_needed     [        $];
  longint     tx_pages_needed  [        $];
  int         wb_timer;
  int         wb_wait_limit;
  longint     wb_wait_longest;
  int         wb_wait_ring;
  int         fetched_index    [NUM_RINGS] [int];
  bit         done_hold;
  bit         done_newest;
  bit         empty_expected;
  longint     read_order;
  longint     done_order_max;
  int         done_reversals;
  int         page_post        [longint];
  int         prefetch_posts   [        $];
  int         xlate_hold_max;
  int         xlate_hold_left;
  int         xlate_holds;
  bit         np_block;
  int         xlate_wait;
  bit         xlate_asked      [ NUM_FUNC];
  int         xlate_ok_count   [ NUM_FUNC];
  int         ctx_func         [64];
  int         blocked_age      [ NUM_FUNC];
  int         blocked_last;

  function automatic longint page_key(int func, logic [63:0] iova);
    return (longint'(func) << 52) | longint'(iova >> 12);
  endfunction

  function void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  function void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function logic [63:0] host_addr(int ring, logic [63:0] iova);
    return (rings[ring].func != 0) ? iova + VF_MEM_OFFSET : iova;
  endfunction

  // Ring of a host address inside a ring's descriptor area
  function int ring_of_addr(int func, logic [63:0] addr);
    for (int r = 0; r < NUM_RINGS; r++) begin
      logic [63:0] start;
      if (rings[r].size_log == 0 || rings[r].func != func) continue;
      start = host_addr(r, rings[r].base);
      if (addr >= start && addr < start + 64'(rings[r].size() * 16)) return r;
    end
    return -1;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Register bus
  // ===========================================================================

  semaphore reg_lock = new(1);

  task automatic reg_write(int func, bit vf, logic [19:0] offset, logic [63:0] value);
    reg_lock.get(1);
    @(posedge clk);
    reg_req_valid       <= 1'b1;
    reg_req.write       <= 1'b1;
    reg_req.func        <= FUNC_W'(func);
    reg_req.vf_bar      <= vf;
    reg_req.offset      <= offset;
    reg_req.byte_enable <= 8'hFF;
    reg_req.wdata       <= value;
    @(posedge clk);
    reg_req_valid <= 1'b0;
    reg_lock.put(1);
  endtask

  task automatic reg_read(int func, bit vf, logic [19:0] offset, output logic [63:0] value);
    int waited;
    reg_lock.get(1);
    @(posedge clk);
    reg_req_valid       <= 1'b1;
    reg_req.write       <= 1'b0;
    reg_req.func        <= FUNC_W'(func);
    reg_req.vf_bar      <= vf;
    reg_req.offset      <= offset;
    reg_req.byte_enable <= 8'hFF;
    reg_req.wdata       <= '0;
    @(posedge clk);
    reg_req_valid <= 1'b0;
    waited = 0;
    while (!reg_rsp_valid) begin
      @(posedge clk);
      waited++;
      if (waited > REG_READ_MAX_CYCLES) begin
        fail($sformatf("register read of %h not answered", offset));
        value = '0;
        reg_lock.put(1);
        return;
      end
    end
    value = reg_rsp.rdata;
    reg_lock.put(1);
  endtask

  function logic [19:0] pair_offset(int pair, int field);
    return 20'h2_0000 + 20'(pair * 64) + 20'(field * 8);
  endfunction

  // ===========================================================================
  // Ring setup and posting
  // ===========================================================================

  task automatic assign_pair(int pair, int func, int local_queue);
    reg_write(0, 0, 20'h2_4000 + 20'(pair * 8), 64'((1 << 16) | (local_queue << 8) | func));
    rings[pair].func            = func;
    rings[pair].local_queue     = local_queue;
    rings[pair+128].func        = func;
    rings[pair+128].local_queue = local_queue;
  endtask

  task automatic enable_ring(int ring, int size_log, logic [63:0] base, int vector, bit irq);
    int pair;
    int field;
    pair  = ring % 128;
    field = (ring >= 128) ? 4 : 0;
    rings[ring].clear();
    rings[ring].size_log   = size_log;
    rings[ring].base       = base;
    rings[ring].vector     = vector;
    rings[ring].irq_enable = irq;
    reg_write(0, 0, pair_offset(pair, field), base);
    reg_write(0, 0, pair_offset(pair, field + 1),
              64'(size_log | (1 << 8) | (vector << 16) | (int'(irq) << 24)));
    rings[ring].enabled = 1;
  endtask

  task automatic post(int ring, int count);
    int pair;
    int field;
    if (count > rings[ring].free_slots()) count = rings[ring].free_slots();
    if (count <= 0) return;
    pair  = ring % 128;
    field = (ring >= 128) ? 7 : 3;
    for (int k = 0; k < count; k++) begin
      int          index;
      logic [63:0] buffer;
      logic [15:0] length;
      logic [63:0] addr;
      index  = rings[ring].tail;
      buffer = {$urandom, $urandom} & 64'h0000_0FFF_FFFF_FFC0;
      length = 16'($urandom_range(64, 9000));
      addr   = host_addr(ring, rings[ring].base) + 64'(index * 16);
      memory.write_qword(addr, buffer);
      memory.write_qword(addr + 8, 64'(length));
      rings[ring].buffer[index] = buffer;
      rings[ring].length[index] = length;
      rings[ring].reported.delete(index);
      rings[ring].tail = rings[ring].mask(index + 1);
      rings[ring].posted_total++;
    end
    rings[ring].tail_time = cycle;
    reg_write(0, 0, pair_offset(pair, field), 64'(rings[ring].tail));
  endtask

  // ===========================================================================
  // Translation model
  // ===========================================================================

  typedef struct {
    longint     due;
    xlate_rsp_t rsp;
  } xlate_pending_t;

  xlate_pending_t xlate_queue[ $];
  bit             pin_held   [64];
  pin_handle_t    pin_handle [64];
  bit             ctx_busy   [64];

  always @(posedge clk) begin
    if (!rst_n) begin
      xl_req_ready <= 1'b0;
      xl_rsp_valid <= 1'b0;
    end else begin
      // Ready stays low for a while after some prefetches, as it would from a
      // translation unit that holds prefetches until a walker frees
      if (xlate_hold_left > 0) xlate_hold_left--;
      xl_req_ready <= xlate_hold_left == 0 && ($urandom_range(0, 99) < ready_pct);
      if (xl_req_valid && xl_req_ready) begin
        if (!xl_req.pin) begin
          prefetch_count++;
          if (xlate_hold_max > 0 && $urandom_range(0, 7) == 0) begin
            xlate_hold_left = $urandom_range(1, xlate_hold_max);
            xlate_holds++;
          end
          check(xl_req.func != 0, "prefetch for a PF buffer");
          prefetched[page_key(xl_req.func, xl_req.iova)] = 1;
          if (page_post.exists(page_key(xl_req.func, xl_req.iova))) begin
            prefetch_posts.push_back(page_post[page_key(xl_req.func, xl_req.iova)]);
          end
        end else begin
          xlate_pending_t entry;
          int             ring;
          check(!ctx_busy[xl_req.ctx] && !pin_held[xl_req.ctx], $sformatf(
                "translation context %0d reused while busy", xl_req.ctx));
          ctx_busy[xl_req.ctx]   = 1;
          entry.due              = cycle + ((xlate_wait > 0) ? xlate_wait
                                                             : $urandom_range(2, latency_max / 4 + 2));
          entry.rsp              = '0;
          entry.rsp.ctx          = xl_req.ctx;
          entry.rsp.phys_addr    = xl_req.iova + VF_MEM_OFFSET;
          entry.rsp.bytes_to_end = 31'(4096 - xl_req.iova[11:0]);
          entry.rsp.page_size    = PAGE_4K;
          entry.rsp.handle       = pin_handle_t'($urandom);
          entry.rsp.status       = XL_OK;
          ring                   = ring_of_addr(xl_req.func, xl_req.iova + VF_MEM_OFFSET);
          xlate_asked[xl_req.func] = 1;
          ctx_func[xl_req.ctx]     = xl_req.func;
          if (cfg_func_ctrl.quiesce_req[xl_req.func] || !cfg_func_ctrl.bus_master[xl_req.func])
            entry.rsp.status = XL_VF_DISABLED;
          else if (ring >= 0 && ring == fault_ring) entry.rsp.status = XL_NOT_PRESENT;
          else if (ring >= 0 && ring == wb_fault_ring && xl_req.access == ACCESS_WRITE)
            entry.rsp.status = wb_fault_status;
          xlate_queue.push_back(entry);
        end
      end
      xl_rsp_valid <= 1'b0;
      for (int k = 0; k < xlate_queue.size(); k++) begin
        if (xlate_queue[k].due <= cycle) begin
          xl_rsp_valid <= 1'b1;
          xl_rsp       <= xlate_queue[k].rsp;
          ctx_busy[xlate_queue[k].rsp.ctx] = 0;
          if (xlate_queue[k].rsp.status == XL_OK) begin
            xlate_ok_count[ctx_func[xlate_queue[k].rsp.ctx]]++;
            pin_held[xlate_queue[k].rsp.ctx]   = 1;
            pin_handle[xlate_queue[k].rsp.ctx] = xlate_queue[k].rsp.handle;
          end
          xlate_queue.delete(k);
          break;
        end
      end
      if (xl_release_valid) begin
        check(pin_held[xl_release.ctx] && pin_handle[xl_release.ctx] == xl_release.handle,
              $sformatf("release of context %0d that holds no such pin", xl_release.ctx));
        pin_held[xl_release.ctx] = 0;
      end
    end
  end

  // ===========================================================================
  // Completion tracker model
  // ===========================================================================

  typedef struct {
    bit          allocated;
    bit          issued;
    bit          done_sent;
    int          func;
    int          lines;
    logic [63:0] addr;
    int          bytes;
    longint      due;
    bit          fail_read;
    longint      order;
  } tag_t;

  tag_t tags         [TAGS_MAX];
  int   rd_pipe_tag  [   1];
  int   rd_pipe_line [   1];
  bit   rd_pipe_valid[   1];

  // Descriptor tags of the tracker, 32 unless +TAGS sets another count.
  // +READ_WITHDRAWN ends failed reads as withdrawn at egress.
  int           tag_count;
  read_status_e read_fail_status;

  initial begin
    if (!$value$plusargs("TAGS=%d", tag_count)) tag_count = 32;
    read_fail_status = $test$plusargs("READ_WITHDRAWN") ? RD_WITHDRAWN : RD_UR;
    if (tag_count < 1 || tag_count > TAGS_MAX) begin
      $display("TEST FAILED: +TAGS=%0d outside 1 to %0d", tag_count, TAGS_MAX);
      $finish;
    end
  end

  function int free_tag();
    for (int t = 0; t < tag_count; t++) if (!tags[t].allocated) return t;
    return -1;
  endfunction

  // Most tags held at once by each of the first functions
  localparam int PEAK_FUNCS = 8;

  int peak_tags[PEAK_FUNCS];

  always @(posedge clk) begin
    int held[PEAK_FUNCS];
    held = '{default: 0};
    for (int t = 0; t < tag_count; t++) begin
      if (tags[t].allocated && tags[t].func < PEAK_FUNCS) held[tags[t].func]++;
    end
    for (int f = 0; f < PEAK_FUNCS; f++) if (held[f] > peak_tags[f]) peak_tags[f] = held[f];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready   <= 1'b0;
      done_valid    <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_pipe_valid = '{0};
    end else begin
      int t;

      // Grant
      if (alloc_valid && alloc_ready) begin
        t = int'(alloc_tag) - FIRST_TAG;
        check(t >= 0 && t < tag_count && !tags[t].allocated, "grant of a busy tag");
        tags[t]           = '{default: 0};
        tags[t].allocated = 1;
        tags[t].func      = alloc.func;
        tags[t].lines     = alloc.lines;
        check(alloc.reserved == 1'b0, "descriptor read drew on a reservation");
      end
      // As the tracker, an offer stays until it is granted
      t = free_tag();
      alloc_ready <= (t >= 0)
                  && ((alloc_ready && !alloc_valid) || ($urandom_range(0, 99) < ready_pct));
      alloc_tag   <= TAG_W'(FIRST_TAG + ((t >= 0) ? t : 0));

      // Done events, none for a function in quiesce. They can be held, or
      // given newest read first whatever their latency.
      done_valid  <= 1'b0;
      if (!done_hold) begin
        int pick;
        pick = -1;
        for (int k = 0; k < tag_count; k++) begin
          if (tags[k].issued && !tags[k].done_sent && (done_newest || tags[k].due <= cycle)) begin
            if (pick < 0 || (done_newest && tags[k].order > tags[pick].order)) pick = k;
            if (!done_newest) break;
          end
        end
        if (pick >= 0) begin
          tags[pick].done_sent = 1;
          if (tags[pick].order < done_order_max) done_reversals++;
          else done_order_max = tags[pick].order;
          if (cfg_func_ctrl.quiesce_req[tags[pick].func]) begin
            tags[pick].allocated = 0;
          end else begin
            done_valid       <= 1'b1;
            done.tag         <= TAG_W'(FIRST_TAG + pick);
            done.status      <= tags[pick].fail_read ? read_fail_status : RD_OK;
            done.first_qword <= '0;
          end
        end
      end

      // Line reads, data two cycles later
      rd_data_valid <= rd_pipe_valid[0];
      if (rd_pipe_valid[0]) begin
        rd_data <=
          memory.read_line((tags[rd_pipe_tag[0]].addr & ~64'h3F) + 64'(64 * rd_pipe_line[0]));
      end
      rd_pipe_valid[0] = rd_valid;
      if (rd_valid) begin
        t = int'(rd.tag) - FIRST_TAG;
        check(t >= 0 && t < tag_count && tags[t].done_sent && tags[t].allocated,
              "line read of a tag without done event");
        check(int'(rd.line) < tags[t].lines, "line read past the read");
        rd_pipe_tag[0]  = t;
        rd_pipe_line[0] = rd.line;
      end

      if (release_valid) begin
        t = int'(release_tag) - FIRST_TAG;
        check(t >= 0 && t < tag_count && tags[t].allocated && tags[t].done_sent,
              "release of a tag without done event");
        tags[t].allocated = 0;
      end
    end
  end

  // ===========================================================================
  // Egress sink
  // ===========================================================================

  typedef struct {
    int          func;
    logic [63:0] addr;
    int          bytes;
    int          ring;
    int          head;
    logic [63:0] buffer[8];
    logic [15:0] length[8];
    logic [7:0]  status[8];
  } write_t;

  write_t       write_queue[$];
  logic   [7:0] write_bytes[$];

  task automatic check_writeback(write_t wr);
    int ring;
    int count;
    ring  = wr.ring;
    count = wr.bytes / 16;
    for (int j = 0; j < count; j++) begin
      int          index;
      logic [63:0] buffer;
      logic [15:0] length;
      index = rings[ring].mask(wr.head + j);
      for (int b = 0; b < 8; b++) buffer[b*8+:8] = write_bytes[j*16+b];
      length = {write_bytes[j*16+9], write_bytes[j*16+8]};
      check(buffer == wr.buffer[j], $sformatf(
            "ring %0d index %0d writeback buffer %h", ring, index, buffer));
      check(length == wr.length[j] && write_bytes[j*16+10] == wr.status[j], $sformatf(
            "ring %0d index %0d writeback length or status", ring, index));
      check(write_bytes[j*16+11] == 8'h01, "writeback flags");
      check(
        {write_bytes[j*16+15], write_bytes[j*16+14], write_bytes[j*16+13],
             write_bytes[j*16+12]} == 32'd0,
        "writeback reserved bytes");
      for (int b = 0; b < 16; b++)
      memory.write_byte(wr.addr + 64'(j * 16 + b), write_bytes[j*16+b]);
    end
    repeat (wr.bytes) void'(write_bytes.pop_front());

    // Software reuses the slots only after the writeback has landed
    rings[ring].head = rings[ring].mask(wr.head + count);
  endtask

  // Without non-posted credits egress takes no read
  assign eg_rd_taken = eg_rd_ready && !np_block;

  // ===========================================================================
  // Bus Master Enable
  // ===========================================================================
  // A function's age counts the cycles in which its Bus Master Enable has
  // been clear, 1 in the first. No tag may be requested from age 3, and no
  // read or writeback newly presented from age 4. Scenarios change the bit
  // at the falling edge.

  logic eg_wb_held_q;
  logic eg_rd_held_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      eg_wb_held_q <= 1'b0;
      eg_rd_held_q <= 1'b0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        blocked_age[f] = cfg_func_ctrl.bus_master[f] ? 0 : blocked_age[f] + 1;
      end
      if (alloc_valid && blocked_age[alloc.func] > 0) begin
        if (blocked_age[alloc.func] > blocked_last) blocked_last = blocked_age[alloc.func];
        check(blocked_age[alloc.func] < 3, $sformatf(
              "tag request of function %0d %0d cycles after its Bus Master Enable cleared",
              alloc.func, blocked_age[alloc.func] - 1));
      end
      if (eg_rd_valid && !eg_rd_held_q && blocked_age[eg_rd.func] > 0) begin
        if (blocked_age[eg_rd.func] > blocked_last) blocked_last = blocked_age[eg_rd.func];
        check(blocked_age[eg_rd.func] < 4, $sformatf(
              "read of function %0d presented %0d cycles after its Bus Master Enable cleared",
              eg_rd.func, blocked_age[eg_rd.func] - 1));
      end
      if (eg_wb_valid && !eg_wb_held_q && blocked_age[eg_wb.func] > 0) begin
        if (blocked_age[eg_wb.func] > blocked_last) blocked_last = blocked_age[eg_wb.func];
        check(blocked_age[eg_wb.func] < 4, $sformatf(
              "writeback of function %0d presented %0d cycles after its Bus Master Enable cleared",
              eg_wb.func, blocked_age[eg_wb.func] - 1));
      end
      eg_wb_held_q <= eg_wb_valid && !eg_wb_ready;
      eg_rd_held_q <= eg_rd_valid && !eg_rd_taken;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      eg_wb_ready   <= 1'b0;
      eg_rd_ready   <= 1'b0;
      eg_data_ready <= 1'b0;
    end else begin
      eg_wb_ready   <= ($urandom_range(0, 99) < ready_pct);
      eg_rd_ready   <= ($urandom_range(0, 99) < ready_pct);
      eg_data_ready <= ($urandom_range(0, 99) < ready_pct);
      if (eg_rd_valid && eg_rd_taken) begin
        check(!cfg_func_ctrl.quiesced[eg_rd.func], "TLP of a quiesced function");
        check(eg_rd.kind == EG_MEM_RD, "read port carries another kind");
        begin
          int t;
          int ring;
          int lines;
          int latency;
          t     = int'(eg_rd.tag) - FIRST_TAG;
          lines = (int'(eg_rd.addr[5:0]) + int'(eg_rd.byte_count) + 63) / 64;

          // Functions 1 to SLOW_FUNCS read slowly
          if (int'(eg_rd.func) >= 1 && int'(eg_rd.func) <= slow_funcs) begin
            latency = slow_latency;
          end else begin
            latency = $urandom_range(latency_min, latency_max);
          end
          check(t >= 0 && t < tag_count && tags[t].allocated && !tags[t].issued,
                "read with a tag not granted");
          check(tags[t].func == int'(eg_rd.func) && tags[t].lines == lines,
                "read does not match its grant");
          ring = ring_of_addr(eg_rd.func, eg_rd.addr);
          check(ring >= 0, $sformatf("read of %h outside every ring", eg_rd.addr));
          check(
            eg_rd.byte_count >= 16 && eg_rd.byte_count <= 128
                && eg_rd.addr[11:0] + 12'(eg_rd.byte_count - 1) >= eg_rd.addr[11:0],
            "read size or page crossing");
          tags[t].issued    = 1;
          tags[t].addr      = eg_rd.addr;
          tags[t].bytes     = eg_rd.byte_count;
          tags[t].due       = cycle + latency;
          tags[t].fail_read = (ring == read_error_ring) && ($urandom_range(0, 3) == 0);
          tags[t].order     = read_order++;
          if (ring >= 0) begin
            int first;
            mrd_count[ring]++;
            first = int'((eg_rd.addr - host_addr(ring, rings[ring].base)) / 16);
            check(!rings[ring].stopped || cycle < error_time[ring] + 20, $sformatf(
                  "ring %0d read after its error", ring));
            for (int k = 0; k < int'(eg_rd.byte_count) / 16; k++) begin
              if (fetched_index[ring].exists(first + k)) reread_count[ring]++;
              fetched_index[ring][first+k] = 1;
            end
          end
        end
      end
      if (eg_wb_valid && eg_wb_ready) begin
        check(!cfg_func_ctrl.quiesced[eg_wb.func], "TLP of a quiesced function");
        begin
          write_t wr;
          check(eg_wb.kind == EG_MEM_WR, "writeback port carries another kind");
          wr.func  = eg_wb.func;
          wr.addr  = eg_wb.addr;
          wr.bytes = eg_wb.byte_count;
          wr.ring  = ring_of_addr(eg_wb.func, eg_wb.addr);
          check(wr.ring >= 0, $sformatf("writeback to %h outside every ring", eg_wb.addr));
          if (wr.ring >= 0) begin
            ring_model m;
            int        count;
            bit        ok;
            m       = rings[wr.ring];
            count   = wr.bytes / 16;
            wr.head = m.wb_next;
            check(wr.addr == host_addr(wr.ring, m.base) + 64'(m.wb_next * 16), $sformatf(
                  "ring %0d writeback at %h, head %0d", wr.ring, wr.addr, m.wb_next));
            check(count >= 1 && count <= 8 && (m.wb_next % 8) + count <= 8,
                  "writeback size or group");
            ok = 1;
            for (int j = 0; j < count; j++) ok &= m.reported.exists(m.mask(m.wb_next + j));
            check(ok, $sformatf("ring %0d writeback ahead of completion", wr.ring));
            if ((m.wb_next % 8) + count < 8) begin
              longint oldest;
              oldest = cycle;
              foreach (m.done_time[i]) if (m.done_time[i] < oldest) oldest = m.done_time[i];
              check(cycle >= oldest + wb_timer, $sformatf(
                    "ring %0d partial writeback of %0d at %0d before the timer, head %0d oldest %0d",
                    wr.ring,
                    count,
                    cycle,
                    m.wb_next,
                    oldest
                    ));
            end
            for (int j = 0; j < count && j < 8; j++) begin
              if (wr.ring < 128 && m.done_status[m.mask(m.wb_next+j)] == 8'(DESC_ST_OK)) begin
                delivered_expected[m.func]++;
              end
              wr.buffer[j] = m.buffer[m.mask(m.wb_next+j)];
              wr.length[j] = m.done_length[m.mask(m.wb_next+j)];
              wr.status[j] = m.done_status[m.mask(m.wb_next+j)];
            end
            for (int j = 0; j < count; j++) begin
              longint waited;
              if (m.done_time.exists(m.mask(m.wb_next + j))) begin
                waited = cycle - m.done_time[m.mask(m.wb_next+j)];
                if (waited > wb_wait_longest) begin
                  wb_wait_longest = waited;
                  wb_wait_ring    = wr.ring;
                end
                check(wb_wait_limit == 0 || waited <= wb_wait_limit, $sformatf(
                      "ring %0d index %0d written back %0d cycles after its report",
                      wr.ring,
                      m.mask(
                        m.wb_next + j
                      ),
                      waited
                      ));
              end
              m.reported.delete(m.mask(m.wb_next + j));
              m.done_time.delete(m.mask(m.wb_next + j));
            end
            m.wb_next = m.mask(m.wb_next + count);
            m.written_total += count;
            if (m.irq_enable) begin
              irq_expected[m.func][m.vector]++;
              irq_frames[m.func][m.vector] += count;
              irq_count_due[m.func][m.vector].push_back(delivered_expected[m.func]);
            end
            write_queue.push_back(wr);
          end
        end
      end
      if (eg_data_valid && eg_data_ready) begin
        int bytes;
        check(write_queue.size() > 0, "write data without a write request");
        if (write_queue.size() > 0) begin
          bytes = write_queue[0].bytes - write_bytes.size();
          if (bytes > 64) bytes = 64;
          for (int b = 0; b < bytes; b++) write_bytes.push_back(eg_data.data[b*8+:8]);
          if (eg_data.last) begin
            check(write_bytes.size() == write_queue[0].bytes, "write data length");
            check_writeback(write_queue.pop_front());
          end
        end
      end
    end
  end

  // ===========================================================================
  // Count sink
  // ===========================================================================
  // Every RX frame reported with status 0 gets exactly one outcome here:
  // delivered at its writeback, or a drop when its writeback is never sent.

  always @(posedge clk) begin
    if (!rst_n) begin
      count_ready <= 1'b0;
    end else begin
      count_ready <= ($urandom_range(0, 99) < ready_pct);
      if (count_valid && count_ready) begin
        check(count.amount != 0 && int'(count.func) < NUM_FUNC, $sformatf(
              "count of %0d for function %0d", count.amount, count.func));
        check(count.counter == CNT_RX_DELIVERED || (count.counter >= CNT_DROP_NOT_PRESENT
                                                    && count.counter <= CNT_DROP_VF_DISABLED),
              $sformatf("count under counter %0d", count.counter));
        count_seen[count.func][count.counter] += longint'(count.amount);
        count_total[count.func] += longint'(count.amount);
        check(count_total[count.func] <= reported_ok[count.func], $sformatf(
              "function %0d has %0d outcomes counted for %0d frames reported", count.func,
              count_total[count.func], reported_ok[count.func]));
      end
    end
  end

  // ===========================================================================
  // Interrupt sink
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_ready <= 1'b0;
    end else begin
      irq_ready <= ($urandom_range(0, 99) < ready_pct);
      if (irq_valid && irq_ready) begin
        irq_seen++;
        check(irq_expected[irq_event.func][irq_event.vector] > 0, $sformatf(
              "interrupt %0d/%0d before its writeback or error", irq_event.func, irq_event.vector));
        irq_expected[irq_event.func][irq_event.vector]--;
        // The delivered count of a writeback reaches the counters before its
        // event, so its function's count then includes it
        if (irq_count_check && irq_count_due[irq_event.func][irq_event.vector].size() > 0) begin
          longint due;
          due = irq_count_due[irq_event.func][irq_event.vector].pop_front();
          check(count_seen[irq_event.func][CNT_RX_DELIVERED] >= due, $sformatf(
                "interrupt %0d/%0d with %0d delivered counted, %0d written back before it",
                irq_event.func, irq_event.vector, count_seen[irq_event.func][CNT_RX_DELIVERED],
                due));
        end
        // A writeback event counts its descriptors, an error event counts one
        check(
          irq_event.frames >= 1 && irq_event.frames <= 8, $sformatf(
          "interrupt %0d/%0d counts %0d frames", irq_event.func, irq_event.vector, irq_event.frames
          ));
        irq_frames[irq_event.func][irq_event.vector] -= int'(irq_event.frames);
      end
    end
  end

  // ===========================================================================
  // RX DMA model
  // ===========================================================================

  typedef struct {
    longint     due;
    desc_done_t report;
  } report_t;

  report_t rx_reports       [      $];
  report_t tx_reports       [      $];
  bit      ctx_waiting      [NUM_CTX];
  int      rx_rings         [      $];
  int      tx_rings         [      $];
  int      ctx_next;
  bit      manual_pending;
  int      manual_ring;
  int      empty_count;
  int      disabled_count;
  int      handout_ok_count;

  function automatic void report_done(int ring, int index, bit tx);
    report_t entry;
    entry.due           = cycle + $urandom_range(1, done_latency_max);
    entry.report.ring   = RING_W'(ring);
    entry.report.index  = RING_INDEX_W'(index);
    entry.report.length = 16'($urandom_range(0, int'(rings[ring].length[index])));
    entry.report.status = desc_status_e'(($urandom_range(0, 9) == 0) ? 1 : 0);
    if (tx) tx_reports.push_back(entry);
    else rx_reports.push_back(entry);
  endfunction

  function automatic void note_report(desc_done_t report);
    ring_model m;
    m                           = rings[report.ring];
    if (report.ring < 128 && report.status == DESC_ST_OK) begin
      reported_ok[m.func]++;
      reported_ok_ring[report.ring]++;
    end
    m.reported[report.index]    = 1;
    m.done_length[report.index] = report.length;
    m.done_status[report.index] = report.status;
    m.done_time[report.index]   = cycle;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_valid <= 1'b0;
      rx_done_valid  <= 1'b0;
    end else begin

      // Requests
      if (desc_req_valid && desc_req_ready) begin
        ctx_waiting[desc_req.ctx] = 1;
        desc_req_valid <= 1'b0;
      end else if (!desc_req_valid && manual_pending) begin
        manual_pending = 0;
        desc_req_valid <= 1'b1;
        desc_req.ctx   <= XL_CTX_W'(NUM_CTX - 1);
        desc_req.func  <= FUNC_W'(rings[manual_ring].func);
        desc_req.queue <= LOCAL_QUEUE_W'(rings[manual_ring].local_queue);
      end else if (!desc_req_valid && rx_run && rx_rings.size() > 0 && $urandom_range(
          0, 99
        ) < 40) begin
        int ctx;
        int ring;
        ctx      = ctx_next;
        ring     = rx_rings[$urandom_range(0, rx_rings.size()-1)];
        ctx_next = (ctx_next + 1) % NUM_CTX;
        if (!ctx_waiting[ctx] && !func_stopped[rings[ring].func]) begin
          desc_req_valid <= 1'b1;
          desc_req.ctx   <= XL_CTX_W'(ctx);
          desc_req.func  <= FUNC_W'(rings[ring].func);
          desc_req.queue <= LOCAL_QUEUE_W'(rings[ring].local_queue);
        end
      end

      // Responses
      if (desc_rsp_valid) begin
        ring_model m;
        check(ctx_waiting[desc_rsp.ctx], "response to a context that did not ask");
        ctx_waiting[desc_rsp.ctx] = 0;
        m                         = rings[desc_rsp.ring];
        case (desc_rsp.status)
          DQ_OK: begin
            handout_ok_count++;
            check(m.enabled && !m.stopped, $sformatf("hand-out from stopped ring %0d", desc_rsp.ring
                  ));
            check(
              int'(desc_rsp.index) == m.handout, $sformatf(
              "ring %0d handed index %0d, expected %0d", desc_rsp.ring, desc_rsp.index, m.handout));
            check(
              desc_rsp.buffer == m.buffer[desc_rsp.index]
                  && desc_rsp.length == m.length[desc_rsp.index],
              $sformatf("ring %0d index %0d descriptor contents", desc_rsp.ring, desc_rsp.index));
            // Every page that a frame can reach must be prefetched
            if (desc_rsp.ring < 128 && m.func != 0) begin
              longint span;
              span = desc_rsp.length > MAX_FRAME_BYTES ? MAX_FRAME_BYTES : desc_rsp.length;
              for (
                longint a = desc_rsp.buffer >> 12; a <= (desc_rsp.buffer + span - 1) >> 12; a++
              ) begin
                pages_needed.push_back(page_key(m.func, a << 12));
              end
            end
            m.handout = m.mask(int'(desc_rsp.index) + 1);
            m.handed_total++;
            report_done(desc_rsp.ring, desc_rsp.index, 0);
          end
          DQ_EMPTY: begin
            empty_count++;
            check(m.pending_handout() == 0 || cycle < m.tail_time + 20 || empty_expected, $sformatf(
                  "ring %0d empty with %0d posted", desc_rsp.ring, m.pending_handout()));
          end
          default: begin
            disabled_count++;
            check(
              !m.enabled || m.stopped || func_stopped[m.func]
                  || int'(desc_rsp.ring) == read_error_ring || int'(desc_rsp.ring) == fault_ring
                  || int'(desc_rsp.ring) == wb_fault_ring,
              $sformatf("ring %0d refused while enabled", desc_rsp.ring));
          end
        endcase
      end

      // Completion reports in any order
      if (rx_done_valid && rx_done_ready) begin
        note_report(rx_done);
        rx_done_valid <= 1'b0;
      end else if (!rx_done_valid || rx_done_ready) begin
        rx_done_valid <= 1'b0;
        for (int k = 0; k < rx_reports.size(); k++) begin
          if (rx_reports[k].due <= cycle && $urandom_range(0, 3) != 0) begin
            rx_done_valid <= 1'b1;
            rx_done       <= rx_reports[k].report;
            rx_reports.delete(k);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // TX DMA model
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_desc_ready <= 1'b0;
      tx_done_valid <= 1'b0;
    end else begin
      tx_desc_ready <= tx_run && ($urandom_range(0, 99) < ready_pct);
      if (tx_desc_valid && tx_desc_ready) begin
        ring_model m;
        m = rings[tx_desc.ring];
        check(tx_desc.ring >= 128 && m.enabled && !m.stopped, "TX descriptor of a stopped ring");
        check(int'(tx_desc.func) == m.func, "TX descriptor function");
        check(int'(tx_desc.index) == m.handout, $sformatf(
              "TX ring %0d pushed index %0d, expected %0d", tx_desc.ring, tx_desc.index, m.handout
              ));
        check(
          tx_desc.buffer == m.buffer[tx_desc.index] && tx_desc.length == m.length[tx_desc.index],
          $sformatf("TX ring %0d index %0d descriptor contents", tx_desc.ring, tx_desc.index));
        // TX buffer pages of a VF are prefetched at hand-out when the
        // prefetch queue has room
        if (m.func != 0) begin
          longint span;
          span = tx_desc.length > MAX_FRAME_BYTES ? MAX_FRAME_BYTES : tx_desc.length;
          for (longint a = tx_desc.buffer >> 12; a <= (tx_desc.buffer + span - 1) >> 12; a++) begin
            tx_pages_needed.push_back(page_key(m.func, a << 12));
          end
        end
        m.handout = m.mask(int'(tx_desc.index) + 1);
        m.handed_total++;
        tx_func_pushes[tx_desc.func]++;
        if (tx_hold[tx_desc.func]) tx_held_pushes[tx_desc.func]++;
        report_done(tx_desc.ring, tx_desc.index, 1);
      end
      if (tx_done_valid && tx_done_ready) begin
        note_report(tx_done);
        tx_done_valid <= 1'b0;
      end else if (!tx_done_valid || tx_done_ready) begin
        tx_done_valid <= 1'b0;
        for (int k = 0; k < tx_reports.size(); k++) begin
          if (tx_reports[k].due <= cycle && $urandom_range(0, 3) != 0) begin
            tx_done_valid <= 1'b1;
            tx_done       <= tx_reports[k].report;
            tx_reports.delete(k);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Keep the rings topped up until every ring has seen its quota
  task automatic traffic(int quota, int max_cycles);
    longint stop_at;
    stop_at = cycle + max_cycles;
    while (cycle < stop_at) begin
      bit done_all;
      done_all = 1;
      foreach (rx_rings[k]) begin
        int r;
        r = rx_rings[k];
        if (!rings[r].enabled || rings[r].stopped || func_stopped[rings[r].func]) continue;
        if (rings[r].posted_total < quota) begin
          done_all = 0;
          if ($urandom_range(0, 3) == 0) post(r, $urandom_range(1, 12));
        end
      end
      foreach (tx_rings[k]) begin
        int r;
        r = tx_rings[k];
        if (!rings[r].enabled || rings[r].stopped || func_stopped[rings[r].func]) continue;
        if (rings[r].posted_total < quota) begin
          done_all = 0;
          if ($urandom_range(0, 3) == 0) post(r, $urandom_range(1, 12));
        end
      end
      if (done_all) break;
      wait_cycles($urandom_range(1, 20));
    end
  endtask

  // Wait until every posted descriptor has been written back
  task automatic drain(int max_cycles);
    longint stop_at;
    stop_at = cycle + max_cycles;
    while (cycle < stop_at) begin
      bit idle;
      idle = 1;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (rings[r].enabled && !rings[r].stopped && !func_stopped[rings[r].func]
            && rings[r].head != rings[r].tail)
          idle = 0;
      end
      if (idle) return;
      wait_cycles(16);
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (rings[r].enabled && !rings[r].stopped && rings[r].head != rings[r].tail) begin
        fail($sformatf(
             "ring %0d not drained: tail %0d handout %0d head %0d",
             r,
             rings[r].tail,
             rings[r].handout,
             rings[r].head
             ));
      end
    end
  endtask

  // Registers must show the model's head and tail
  task automatic check_ring_registers(int ring);
    logic [63:0] value;
    int          pair;
    int          field;
    pair  = ring % 128;
    field = (ring >= 128) ? 4 : 0;
    reg_read(0, 0, pair_offset(pair, field + 2), value);
    check(int'(value) == rings[ring].head, $sformatf(
          "ring %0d HEAD %0d, expected %0d", ring, value, rings[ring].head));
    reg_read(0, 0, pair_offset(pair, field + 3), value);
    check(int'(value) == rings[ring].tail, $sformatf("ring %0d TAIL", ring));
    reg_read(0, 0, pair_offset(pair, field + 1), value);
    check(value[8] == rings[ring].enabled && value[31] == rings[ring].stopped && value[30] == 1'b0,
          $sformatf("ring %0d CTRL %h", ring, value));
  endtask

  // Pairs 0..pairs-1 go to functions round robin among funcs
  task automatic setup_pairs(int pairs, int funcs, int first_func, int size_log, bit tx);
    for (int q = 0; q < pairs; q++) begin
      int func;
      func = (funcs == 0) ? 0 : first_func + (q % funcs);
      assign_pair(q, func, q / ((funcs == 0) ? 1 : funcs));
      enable_ring(q, size_log, 64'h10_0000 + 64'(q) * 64'h1_0000, q % 8, 1);
      rx_rings.push_back(q);
      if (tx) begin
        enable_ring(q + 128, size_log, 64'h90_0000 + 64'(q) * 64'h1_0000, (q + 1) % 8, 1);
        tx_rings.push_back(q + 128);
      end
    end
  endtask

  task automatic scenario_traffic();
    int pairs;
    int funcs;
    int size_log;
    if (!$value$plusargs("PAIRS=%d", pairs)) pairs = 8;
    if (!$value$plusargs("FUNCS=%d", funcs)) funcs = 0;
    if (!$value$plusargs("SIZE_LOG=%d", size_log)) size_log = 7;
    setup_pairs(pairs, funcs, 1, size_log, 1);
    rx_run = 1;
    tx_run = 1;
    traffic(300, 200000);
    drain(100000);
    for (int q = 0; q < pairs; q++) begin
      check_ring_registers(q);
      check_ring_registers(q + 128);
    end
  endtask

  // One descriptor posted on an empty ring is fetched and used at once
  task automatic scenario_single();
    logic [63:0] value;
    setup_pairs(4, 0, 0, 5, 0);
    for (int n = 0; n < 200; n++) begin
      int     r;
      longint start;
      r = n % 4;
      post(r, 1);
      wait_cycles(4);
      start          = cycle;
      manual_ring    = r;
      manual_pending = 1;
      while (manual_pending || !ctx_waiting[NUM_CTX-1]) @(posedge clk);
      while (ctx_waiting[NUM_CTX-1] && cycle < start + 400) @(posedge clk);
      check(!ctx_waiting[NUM_CTX-1], "single descriptor not handed out");
      check(rings[r].handout == rings[r].tail, "single descriptor hand-out");
    end
    drain(20000);
    reg_read(0, 0, pair_offset(0, 2), value);
    check(int'(value) == rings[0].head, "HEAD after single posts");
  endtask

  // A failed descriptor read or translation stops its ring
  task automatic scenario_errors();
    logic [63:0] value;
    setup_pairs(6, 2, 1, 6, 1);
    read_error_ring = 2;
    fault_ring      = 3;

    // One error interrupt is expected on each of the two rings
    irq_expected[rings[2].func][rings[2].vector]++;
    irq_expected[rings[3].func][rings[3].vector]++;
    irq_frames[rings[2].func][rings[2].vector]++;
    irq_frames[rings[3].func][rings[3].vector]++;
    rx_run = 1;
    tx_run = 1;
    fork
      traffic(200, 80000);
      begin
        // Record the stop when the error is seen on the ring's registers
        for (int n = 0; n < 2000; n++) begin
          for (int r = 2; r <= 3; r++) begin
            if (!rings[r].stopped) begin
              reg_read(0, 0, pair_offset(r, 1), value);
              if (value[31]) begin
                rings[r].stopped = 1;
                error_time[r]    = cycle;
              end
            end
          end
          if (rings[2].stopped && rings[3].stopped) break;
          wait_cycles(40);
        end
      end
    join
    check(rings[2].stopped, "read error did not stop its ring");
    check(rings[3].stopped, "translation fault did not stop its ring");
    drain(60000);
    wait_cycles(2000);
    for (int q = 0; q < 6; q++) if (q != 2 && q != 3) check_ring_registers(q);
  endtask

  // A writeback that fails translation stops its ring. Busy clears once no
  // descriptor of the ring is held, and enable then starts the ring afresh.
  task automatic scenario_wb_fault();
    logic [63:0] value;
    int          ring;
    int          pair;
    int          field;
    int          tx;
    int          fault;
    int          waited;
    if (!$value$plusargs("WB_FAULT_TX=%d", tx)) tx = 0;
    if (!$value$plusargs("WB_FAULT=%d", fault)) fault = int'(XL_PERMISSION);
    setup_pairs(2, 1, 1, 5, 1);
    ring            = tx ? 128 : 0;
    pair            = ring % 128;
    field           = tx ? 4 : 0;
    wb_fault_ring   = ring;
    wb_fault_status = xlate_status_e'(fault);
    irq_expected[rings[ring].func][rings[ring].vector]++;
    irq_frames[rings[ring].func][rings[ring].vector]++;
    rx_run = 1;
    tx_run = 1;

    // An RX ring keeps descriptors in the prefetch store when it stops: RX
    // DMA asks for no more after the first three until the error is seen
    post(ring, tx ? 6 : 16);
    post(ring ^ 1, 6);
    if (!tx) begin
      waited = 0;
      while (rings[ring].handed_total < 3 && waited < 20000) begin
        wait_cycles(1);
        waited++;
      end
      rx_run = 0;
    end

    // The first writeback fails and stops the ring
    waited = 0;
    do begin
      wait_cycles(20);
      waited += 20;
      reg_read(0, 0, pair_offset(pair, field + 1), value);
    end while (!value[31] && waited < 20000);
    check(value[31], $sformatf("ring %0d not stopped by its failed writeback", ring));
    rings[ring].stopped = 1;
    error_time[ring]    = cycle;
    rx_run              = 1;

    // HEAD stays at the failed writeback, which is the ring's first
    reg_read(0, 0, pair_offset(pair, field + 2), value);
    check(value == 0, $sformatf("ring %0d HEAD %0d after its failed writeback", ring, value));
    wait_cycles(3000);
    if (!tx) begin
      check(rings[ring].handed_total < 16, $sformatf(
            "ring %0d handed out all %0d descriptors before its error", ring,
            rings[ring].handed_total));
    end

    // Disable and wait for busy to clear
    reg_write(0, 0, pair_offset(pair, field + 1),
              64'(rings[ring].size_log | (rings[ring].vector << 16) | (1 << 24)));
    rings[ring].enabled = 0;
    waited = 0;
    do begin
      wait_cycles(20);
      waited += 20;
      reg_read(0, 0, pair_offset(pair, field + 1), value);
    end while (value[30] && waited < 4000);
    check(!value[30], $sformatf("ring %0d busy %0d cycles after its disable, CTRL %h", ring,
                                waited, value));
    check(value[31] && !value[8], $sformatf("ring %0d CTRL %h after disable", ring, value));
    reg_read(0, 0, pair_offset(pair, field + 2), value);
    check(value == 0, $sformatf("ring %0d HEAD %0d once busy cleared", ring, value));
    wait_cycles(50);
    check(count_seen[rings[ring].func][9+fault] == reported_ok_ring[ring], $sformatf(
          "ring %0d: %0d frames counted under reason %0d, %0d reported", ring,
          count_seen[rings[ring].func][9+fault], fault, reported_ok_ring[ring]));

    // Enable starts the ring afresh. The DMA models pause around the write,
    // so that no refusal of the disabled ring is taken for one of the new.
    rx_run = 0;
    tx_run = 0;
    wait_cycles(200);
    wb_fault_ring = -1;
    enable_ring(ring, 5, rings[ring].base, rings[ring].vector, 1);
    rx_run = 1;
    tx_run = 1;
    reg_read(0, 0, pair_offset(pair, field + 1), value);
    check(value[8] && !value[30] && !value[31], $sformatf(
          "ring %0d CTRL %h after enable", ring, value));
    reg_read(0, 0, pair_offset(pair, field + 2), value);
    check(value == 0, $sformatf("ring %0d HEAD %0d after enable", ring, value));
    reg_read(0, 0, pair_offset(pair, field + 3), value);
    check(value == 0, $sformatf("ring %0d TAIL %0d after enable", ring, value));
    post(ring, 4);
    drain(20000);
    check(rings[ring].head == 4, $sformatf("ring %0d wrote back %0d of 4 new descriptors", ring,
                                           rings[ring].head));
    check_ring_registers(ring);
    check_ring_registers(ring ^ 1);
  endtask

  // Frames whose writeback waits for the timer when their function is reset
  // are never written back, and count as VF disabled by the quiesce
  // acknowledge
  task automatic scenario_flr_pending();
    int victim;
    victim = 2;
    reg_write(0, 0, 20'h2_6000, 64'd6000);
    wb_timer = 6000;
    setup_pairs(4, 2, 1, 6, 0);
    rx_run = 1;
    for (int q = 0; q < 4; q++) post(q, 5);
    wait_cycles(1500);
    rx_run = 0;
    wait_cycles(300);
    check(reported_ok[victim] > 0, "no frame of the victim reported");
    check(count_total[victim] == 0, "victim counted before its writeback");
    func_stopped[victim] = 1;
    cfg_func_ctrl.quiesce_req[victim] = 1'b1;
    begin
      int waited;
      waited = 0;
      while (!quiesce_ack[victim] && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(quiesce_ack[victim], "quiesce not acknowledged");
    end
    check(count_seen[victim][CNT_DROP_VF_DISABLED] == reported_ok[victim]
          && count_seen[victim][CNT_RX_DELIVERED] == 0, $sformatf(
          "function %0d at its quiesce acknowledge: %0d VF disabled, %0d delivered, %0d reported",
          victim, count_seen[victim][CNT_DROP_VF_DISABLED], count_seen[victim][CNT_RX_DELIVERED],
          reported_ok[victim]));
    $display("flr_pending: function %0d reported %0d frames, %0d counted VF disabled", victim,
             reported_ok[victim], count_seen[victim][CNT_DROP_VF_DISABLED]);
    cfg_func_ctrl.quiesced[victim]  = 1'b1;
    cfg_func_ctrl.reset_req[victim] = 1'b1;
    begin
      int waited;
      waited = 0;
      while (!reset_ack[victim] && waited < 2048) begin
        @(posedge clk);
        waited++;
      end
      check(reset_ack[victim], "reset not acknowledged within 2048 cycles");
    end
    cfg_func_ctrl.quiesce_req[victim] = 1'b0;
    cfg_func_ctrl.quiesced[victim]    = 1'b0;
    cfg_func_ctrl.reset_req[victim]   = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (rings[r].enabled && rings[r].func == victim) begin
        rings[r].enabled = 0;
        rings[r].clear();
      end
    end
    irq_expected[victim] = '{default: 0};
    irq_frames[victim]   = '{default: 0};

    // The other function's frames are written back when the timer expires.
    // The drain ends at the last writeback's header, a few cycles before its
    // count has passed the count queue and the sink.
    drain(20000);
    begin
      int waited;
      waited = 0;
      while (count_seen[1][CNT_RX_DELIVERED] < reported_ok[1] && waited < 200) begin
        @(posedge clk);
        waited++;
      end
    end
    check(count_seen[1][CNT_RX_DELIVERED] == reported_ok[1], $sformatf(
          "function 1 counted %0d delivered of %0d", count_seen[1][CNT_RX_DELIVERED],
          reported_ok[1]));
  endtask

  // Idle rings give back borrowed chunks, and read them again once used
  task automatic scenario_idle();
    int idle_rings;
    idle_rings = 40;
    reg_write(0, 0, 20'h2_6008, 64'd600);
    for (int q = 0; q < idle_rings + 1; q++) begin
      assign_pair(q, q / 8, q % 8);
      enable_ring(q, 8, 64'h10_0000 + 64'(q) * 64'h1_0000, 0, 0);
    end
    for (int q = 0; q < idle_rings; q++) post(q, 100);
    wait_cycles(3000);

    // The active ring keeps working while the others are idle
    rx_rings.push_back(idle_rings);
    rx_run = 1;
    for (int n = 0; n < 40; n++) begin
      post(idle_rings, 10);
      wait_cycles(100);
    end
    wait_cycles(3000);

    // Now the idle rings are used, so their returned groups are read again
    for (int q = 0; q < idle_rings; q++) rx_rings.push_back(q);
    drain(200000);
    begin
      int rereads;
      rereads = 0;
      for (int q = 0; q < idle_rings; q++) rereads += reread_count[q];
      check(rereads > 0, "no idle ring read its descriptors again");
      $display("idle rings read %0d descriptors again", rereads);
    end
  endtask

  // Queue map and register rules
  task automatic scenario_registers();
    logic [63:0] value;
    reg_read(0, 0, 20'h2_6000, value);
    check(value == 64'd256, "QM_WB_TIMER reset value");
    reg_read(0, 0, 20'h2_6008, value);
    check(value == 64'd4096, "QM_IDLE_TIMER reset value");
    reg_write(0, 0, 20'h2_6000, 64'd100);
    reg_read(0, 0, 20'h2_6000, value);
    check(value == 64'd100, "QM_WB_TIMER write");

    assign_pair(5, 3, 2);
    reg_read(0, 0, 20'h2_4000 + 5 * 8, value);
    check(value == 64'h1_0203, "QMAP read back");

    // VF view of its local queue reaches the pair
    reg_write(3, 1, 20'h0400 + 2 * 64, 64'h1234_5680);
    reg_read(0, 0, pair_offset(5, 0), value);
    check(value == 64'h1234_5680, "VF write of RX_BASE seen by the PF");
    reg_read(3, 1, 20'h0400 + 2 * 64, value);
    check(value == 64'h1234_5680, "VF read of RX_BASE");

    // Local queue not assigned to the VF
    reg_write(3, 1, 20'h0400 + 1 * 64, 64'hFFFF_0000);
    reg_read(3, 1, 20'h0400 + 1 * 64, value);
    check(value == 0, "unassigned local queue reads 0");
    reg_read(4, 1, 20'h0400 + 2 * 64, value);
    check(value == 0, "local queue of another VF reads 0");

    // Size clamp, tail ignored while disabled, base held while enabled
    reg_write(0, 0, pair_offset(5, 3), 64'd5);
    reg_read(0, 0, pair_offset(5, 3), value);
    check(value == 0, "TAIL write to a disabled ring");
    reg_write(0, 0, pair_offset(5, 1), 64'h0000_000F);
    reg_read(0, 0, pair_offset(5, 1), value);
    check(value[3:0] == 4'd12, "ring size clamped");
    reg_write(0, 0, pair_offset(5, 1), 64'h0103_0106);
    rings[5].size_log = 6;
    rings[5].base     = 64'h1234_5680;
    rings[5].enabled  = 1;
    reg_read(0, 0, pair_offset(5, 1), value);
    check(value == 64'h0103_0106, "RX_CTRL read back");
    reg_write(0, 0, pair_offset(5, 0), 64'hAAAA_0000);
    reg_read(0, 0, pair_offset(5, 0), value);
    check(value == 64'h1234_5680, "RX_BASE write while enabled");
    reg_write(0, 0, pair_offset(5, 3), 64'd9);
    reg_read(0, 0, pair_offset(5, 3), value);
    check(value == 64'd9, "TAIL write to an enabled ring");
    reg_write(0, 0, pair_offset(5, 2), 64'd7);
    reg_read(0, 0, pair_offset(5, 2), value);
    check(value == 0, "HEAD is read only");

    // QMAP write to an enabled pair is ignored
    reg_write(0, 0, 20'h2_4000 + 5 * 8, 64'h1_0004);
    reg_read(0, 0, 20'h2_4000 + 5 * 8, value);
    check(value == 64'h1_0203, "QMAP write to an enabled pair");
    reg_write(0, 0, pair_offset(5, 1), 64'h0000_0006);
    reg_write(0, 0, 20'h2_4000 + 5 * 8, 64'h1_0004);
    reg_read(0, 0, 20'h2_4000 + 5 * 8, value);
    check(value == 64'h1_0004, "QMAP write to a disabled pair");
    reg_read(3, 1, 20'h0400 + 2 * 64, value);
    check(value == 0, "old owner lost the pair");

    // Unused offsets
    reg_read(0, 0, 20'h2_5000, value);
    check(value == 0, "unused offset reads 0");
  endtask

  // Reset of one function leaves the others running
  task automatic scenario_reset();
    int victim;
    victim = 1;
    setup_pairs(8, 2, 1, 7, 1);
    rx_run = 1;
    tx_run = 1;
    traffic(60, 20000);

    // Quiesce: the DMA models stop working for the function first
    func_stopped[victim] = 1;
    for (int k = rx_reports.size() - 1; k >= 0; k--) begin
      if (rings[rx_reports[k].report.ring].func == victim) rx_reports.delete(k);
    end
    for (int k = tx_reports.size() - 1; k >= 0; k--) begin
      if (rings[tx_reports[k].report.ring].func == victim) tx_reports.delete(k);
    end
    cfg_func_ctrl.quiesce_req[victim] = 1'b1;
    begin
      int waited;
      waited = 0;
      while (!quiesce_ack[victim] && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(quiesce_ack[victim], "quiesce not acknowledged");
      check(count_total[victim] == reported_ok[victim], $sformatf(
            "function %0d at its quiesce acknowledge: %0d outcomes counted for %0d frames",
            victim, count_total[victim], reported_ok[victim]));
    end
    cfg_func_ctrl.quiesced[victim] = 1'b1;
    begin
      bit busy;
      do begin
        busy = 0;
        for (int t = 0; t < tag_count; t++) if (tags[t].allocated && tags[t].func == victim) busy = 1;
        @(posedge clk);
      end while (busy);
    end
    cfg_func_ctrl.reset_req[victim] = 1'b1;
    begin
      int waited;
      waited = 0;
      while (!reset_ack[victim] && waited < 2048) begin
        @(posedge clk);
        waited++;
      end
      check(reset_ack[victim], "reset not acknowledged within 2048 cycles");
    end
    cfg_func_ctrl.quiesce_req[victim] = 1'b0;
    cfg_func_ctrl.quiesced[victim]    = 1'b0;
    cfg_func_ctrl.reset_req[victim]   = 1'b0;
    wait_cycles(4);
    check(!quiesce_ack[victim] && !reset_ack[victim], "acknowledges held after the reset");

    // The function's rings are cleared, the others go on
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (rings[r].enabled && rings[r].func == victim) begin
        rings[r].enabled = 0;
        rings[r].clear();
        irq_expected[victim] = '{default: 0};
        irq_frames[victim]   = '{default: 0};
        check_ring_registers(r);
      end
    end
    traffic(200, 100000);
    drain(100000);

    // The function's rings work again once enabled
    for (int q = 0; q < 8; q++) begin
      if (rings[q].func == victim) begin
        enable_ring(q, 7, rings[q].base, q % 8, 1);
        enable_ring(q + 128, 7, rings[q+128].base, (q + 1) % 8, 1);
      end
    end
    wait_cycles(10);
    func_stopped[victim] = 0;
    for (int r = 0; r < NUM_RINGS; r++) rings[r].posted_total = 0;
    traffic(100, 100000);
    drain(100000);
    for (int q = 0; q < 8; q++) begin
      check_ring_registers(q);
      check_ring_registers(q + 128);
    end
  endtask

  // PF FLR: every function is quiesced and reset at once, which clears every
  // ring, every queue assignment and the settings
  task automatic scenario_pf_flr();
    logic [63:0] value;
    setup_pairs(8, 2, 1, 7, 1);
    rx_run = 1;
    tx_run = 1;
    traffic(60, 20000);

    for (int f = 0; f < NUM_FUNC; f++) func_stopped[f] = 1;
    rx_reports.delete();
    tx_reports.delete();
    cfg_func_ctrl.quiesce_req = '1;
    begin
      int waited;
      waited = 0;
      while (quiesce_ack != '1 && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(quiesce_ack == '1, "PF FLR quiesce not acknowledged by every function");
    end
    cfg_func_ctrl.quiesced = '1;
    begin
      bit busy;
      do begin
        busy = 0;
        for (int t = 0; t < tag_count; t++) if (tags[t].allocated) busy = 1;
        @(posedge clk);
      end while (busy);
    end
    // Step 4 follows the quiesce of RX DMA, which waits until its finished
    // frames have been taken. A report taken in the cycle of the reset request
    // would otherwise land on either side of the model's clear.
    while (rx_reports.size() > 0 || rx_done_valid) @(posedge clk);

    // The host resets once the counts of frames reported after the quiesce
    // acknowledge have left
    wait_cycles(20);
    while (count_valid) @(posedge clk);
    cfg_func_ctrl.reset_req = '1;

    // The PF reset clears every counter, so the count model starts again. A
    // frame reported after the quiesce acknowledge is cleared with the rest.
    count_seen         = '{default: '{default: 0}};
    count_total        = '{default: 0};
    reported_ok        = '{default: 0};
    reported_ok_ring   = '{default: 0};
    delivered_expected = '{default: 0};
    begin
      int waited;
      waited = 0;
      while (reset_ack != '1 && waited < 2048) begin
        @(posedge clk);
        waited++;
      end
      check(reset_ack == '1, "PF FLR reset not acknowledged within 2048 cycles");
    end
    cfg_func_ctrl.quiesce_req = '0;
    cfg_func_ctrl.quiesced    = '0;
    cfg_func_ctrl.reset_req   = '0;
    wait_cycles(4);

    // Every ring disabled and cleared, every assignment and setting at reset
    for (int r = 0; r < NUM_RINGS; r++) begin
      rings[r].enabled = 0;
      rings[r].clear();
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      irq_expected[f] = '{default: 0};
      irq_frames[f]   = '{default: 0};
    end
    for (int q = 0; q < 8; q++) begin
      reg_read(0, 0, 20'h2_4000 + 20'(q * 8), value);
      check(value == 0, $sformatf("QMAP of pair %0d after PF FLR reads %h", q, value));
      reg_read(0, 0, 20'h2_0000 + 20'(q * 64) + 20'h08, value);
      check(value == 0, $sformatf("RX_CTRL of pair %0d after PF FLR reads %h", q, value));
    end
    reg_read(0, 0, 20'h2_6000, value);
    check(value == 64'd256, "QM_WB_TIMER after PF FLR");

    // Everything works again once set up anew
    rx_rings.delete();
    tx_rings.delete();
    for (int f = 0; f < NUM_FUNC; f++) func_stopped[f] = 0;
    for (int r = 0; r < NUM_RINGS; r++) rings[r].posted_total = 0;
    setup_pairs(8, 2, 1, 7, 1);
    traffic(100, 100000);
    drain(100000);
    for (int q = 0; q < 8; q++) begin
      check_ring_registers(q);
      check_ring_registers(q + 128);
    end
  endtask

  // One RX ring at 100 GbE line rate for 256-byte frames needs a hand-out
  // every 9.9 cycles. The host reposts buffers as they are written back, and
  // the rate is taken over the hand-outs after the first RATE_WARM.
  // The window is 19,500 hand-outs because the ring's writebacks each wait
  // for a pinned lookup of random latency, which moves the figure of a
  // 5,500 hand-out window by up to 0.3 cycles between draws, as much as the
  // margin to the target.
  localparam real LINE_RATE_INTERVAL = 9.9;

  task automatic scenario_rate();
    int     count;
    int     warm;
    longint first;
    longint last;
    longint stop_at;
    real    interval;
    if (!$value$plusargs("RATE_COUNT=%d", count)) count = 20000;
    if (!$value$plusargs("RATE_WARM=%d", warm)) warm = 500;
    setup_pairs(1, 1, 1, 12, 0);
    post(0, rings[0].free_slots());
    wait_cycles(4 * latency_max + 200);

    rx_run  = 1;
    first   = 0;
    stop_at = cycle + 40 * count;
    while (rings[0].handed_total < count && cycle < stop_at) begin
      if (first == 0 && rings[0].handed_total >= warm) first = cycle;
      if (rings[0].free_slots() >= 64) post(0, rings[0].free_slots());
      wait_cycles(1);
    end
    last = cycle;
    check(rings[0].handed_total >= count, $sformatf(
          "%0d of %0d descriptors handed out", rings[0].handed_total, count));

    interval = real'(last - first) / real'(count - warm);
    $display(
      "measure: one ring hand-out every %0.2f cycles (%0.1f Mpps at 450 MHz) over %0d hand-outs, %0d written back, target %0.1f cycles",
      interval, 450.0 / interval, count - warm, rings[0].written_total, LINE_RATE_INTERVAL);
    check(interval <= LINE_RATE_INTERVAL, $sformatf(
          "one ring hands out a descriptor every %0.2f cycles, slower than %0.1f",
          interval,
          LINE_RATE_INTERVAL
          ));
    check(rings[0].written_total >= count - 2 * DESC_RING_CAP, $sformatf(
          "only %0d descriptors written back", rings[0].written_total));
    drain(200000);
    rx_run = 0;
    check_ring_registers(0);
  endtask

  // Functions 1 to 4 own two TX rings each and their descriptor reads take
  // SLOW_LATENCY cycles. None of them may hold more than SLOW_READS_MAX tags,
  // and the RX ring of function 5 must keep the line rate. TX descriptors are
  // taken as soon as they are read, so the slow rings keep reading without
  // holding any RX context.
  task automatic scenario_isolation();
    int     count;
    int     warm;
    int     healthy;
    longint first;
    longint last;
    longint stop_at;
    real    interval;
    int     slow_reads_max;
    if (!$value$plusargs("RATE_COUNT=%d", count)) count = 3000;
    if (!$value$plusargs("RATE_WARM=%d", warm)) warm = 500;
    if (!$value$plusargs("SLOW_READS_MAX=%d", slow_reads_max)) slow_reads_max = 2;
    for (int q = 0; q < 8; q++) begin
      assign_pair(q, 1 + q % 4, q / 4);
      enable_ring(q + 128, 12, 64'h90_0000 + 64'(q) * 64'h1_0000, q % 8, 1);
      tx_rings.push_back(q + 128);
    end
    healthy = 8;
    assign_pair(healthy, 5, 0);
    enable_ring(healthy, 12, 64'h10_0000 + 64'(healthy) * 64'h1_0000, 0, 1);
    rx_rings.push_back(healthy);
    post(healthy, rings[healthy].free_slots());
    foreach (tx_rings[k]) post(tx_rings[k], 256);
    tx_run = 1;
    wait_cycles(4 * latency_max + 200);

    rx_run  = 1;
    first   = 0;
    stop_at = cycle + 40 * count;
    while (rings[healthy].handed_total < count && cycle < stop_at) begin
      if (first == 0 && rings[healthy].handed_total >= warm) first = cycle;
      if (rings[healthy].free_slots() >= 64) post(healthy, rings[healthy].free_slots());
      wait_cycles(1);
    end
    last = cycle;
    check(rings[healthy].handed_total >= count, $sformatf(
          "%0d of %0d descriptors handed out", rings[healthy].handed_total, count));

    interval = real'(last - first) / real'(count - warm);
    $display(
      "measure: beside 4 slow functions, one ring hand-out every %0.2f cycles, target %0.1f; most tags held by functions 1 to 5: %0d %0d %0d %0d %0d",
      interval, LINE_RATE_INTERVAL, peak_tags[1], peak_tags[2], peak_tags[3], peak_tags[4],
      peak_tags[5]);
    check(interval <= LINE_RATE_INTERVAL, $sformatf(
          "the ring of function 5 hands out a descriptor every %0.2f cycles", interval));
    for (int f = 1; f <= 4; f++) begin
      check(peak_tags[f] >= 1 && peak_tags[f] <= slow_reads_max, $sformatf(
            "function %0d held %0d tags at once", f, peak_tags[f]));
    end

    // Reads after this return in time, so the slow rings drain
    slow_funcs = 0;
    drain(400000);
    rx_run = 0;
    tx_run = 0;
  endtask

  // TX rings of a held function are passed over while other functions' rings
  // are served, and are served again when the hold drops. Functions 1 and 2
  // own two TX rings each.
  task automatic tx_hold_post(int count);
    foreach (tx_rings[k]) post(tx_rings[k], count);
  endtask

  function automatic bit tx_func_drained(int func);
    foreach (tx_rings[k]) begin
      int r;
      r = tx_rings[k];
      if (rings[r].func == func && rings[r].handout != rings[r].tail) return 0;
    end
    return 1;
  endfunction

  task automatic scenario_tx_hold();
    localparam int POSTS = 40;
    longint stop_at;
    int     held_before;
    int     served_before;
    int     late;

    setup_pairs(4, 2, 1, 7, 1);
    tx_run = 1;

    // Function 1 held from the start
    @(posedge clk);
    tx_hold[1] <= 1'b1;
    wait_cycles(4);
    tx_hold_post(POSTS);
    stop_at = cycle + 20000;
    while (!tx_func_drained(2) && cycle < stop_at) @(posedge clk);
    check(tx_func_drained(2), "TX rings of function 2 not served while function 1 is held");
    wait_cycles(2000);
    check(tx_func_pushes[1] == 0, $sformatf(
          "%0d TX descriptors of held function 1 handed out", tx_func_pushes[1]));
    check(tx_func_pushes[2] == 2 * POSTS, $sformatf(
          "function 2 handed out %0d TX descriptors, expected %0d", tx_func_pushes[2], 2 * POSTS));

    // Hold dropped
    @(posedge clk);
    tx_hold[1] <= 1'b0;
    stop_at = cycle + 20000;
    while (!tx_func_drained(1) && cycle < stop_at) @(posedge clk);
    check(tx_func_drained(1), "TX rings of function 1 not served after its hold dropped");
    check(tx_func_pushes[1] == 2 * POSTS, $sformatf(
          "function 1 handed out %0d TX descriptors, expected %0d", tx_func_pushes[1], 2 * POSTS));

    // Hold raised on function 2 while both functions are busy. The hold
    // reaches the ring pick two cycles late, so up to five descriptors still
    // go out.
    tx_hold_post(POSTS);
    stop_at = cycle + 20000;
    while (tx_func_pushes[2] < 2 * POSTS + 8 && cycle < stop_at) @(posedge clk);
    tx_hold[2] <= 1'b1;
    held_before   = tx_func_pushes[2];
    served_before = tx_func_pushes[1];
    stop_at       = cycle + 20000;
    while (!tx_func_drained(1) && cycle < stop_at) @(posedge clk);
    check(tx_func_drained(1), "TX rings of function 1 not served while function 2 is held");
    check(tx_func_pushes[1] > served_before, "function 1 handed out nothing while 2 was held");
    wait_cycles(2000);
    late = tx_held_pushes[2];
    check(late <= 5, $sformatf("%0d TX descriptors of function 2 after its hold rose", late));
    check(!tx_func_drained(2), "function 2 drained although held");
    $display("tx_hold: function 2 handed out %0d TX descriptors before its hold rose and %0d after",
             held_before - 2 * POSTS, late);

    @(posedge clk);
    tx_hold[2] <= 1'b0;
    stop_at = cycle + 20000;
    while (!tx_func_drained(2) && cycle < stop_at) @(posedge clk);
    check(tx_func_drained(2), "TX rings of function 2 not served after its hold dropped");
    check(tx_func_pushes[2] == 4 * POSTS, $sformatf(
          "function 2 handed out %0d TX descriptors, expected %0d", tx_func_pushes[2], 4 * POSTS));
    drain(100000);
    foreach (tx_rings[k]) check_ring_registers(tx_rings[k]);
  endtask

  // Reads of one VF ring are answered newest first. The descriptors must
  // still be handed out in ring order, and their buffer pages prefetched in
  // ring order, which the fill order alone gives.
  function automatic int reads_waiting();
    int count;
    count = 0;
    foreach (tags[t]) if (tags[t].issued && !tags[t].done_sent) count++;
    return count;
  endfunction

  task automatic scenario_fill_order();
    localparam int POSTS = 400;
    longint stop_at;
    int     posted;
    int     batches;
    int     last_post;
    int     out_of_order;

    setup_pairs(1, 1, 1, 7, 0);
    empty_expected = 1;
    done_hold      = 1;
    rx_run         = 1;
    posted         = 0;
    batches        = 0;
    stop_at        = cycle + 400000;
    while (rings[0].handed_total < POSTS && cycle < stop_at) begin
      int waiting;

      // Post, and note the posting number of every page a buffer reaches
      if (posted < POSTS && rings[0].free_slots() >= 16) begin
        int first;
        int count;
        first = rings[0].tail;
        count = rings[0].free_slots();
        if (count > POSTS - posted) count = POSTS - posted;
        post(0, count);
        for (int k = 0; k < count; k++) begin
          int            index;
          logic   [63:0] buffer;
          longint        span;
          index = rings[0].mask(first + k);
          buffer = rings[0].buffer[index];
          span   = rings[0].length[index] > MAX_FRAME_BYTES
                 ? MAX_FRAME_BYTES : rings[0].length[index];
          for (longint a = buffer >> 12; a <= (buffer + span - 1) >> 12; a++) begin
            page_post[page_key(rings[0].func, a<<12)] = posted + k;
          end
        end
        posted += count;
      end

      // Let the reads build up, then answer them newest first
      waiting = reads_waiting();
      wait_cycles(60);
      if (waiting > 0 && reads_waiting() == waiting) begin
        batches++;
        done_newest = 1;
        done_hold   = 0;
        while (reads_waiting() > 0) @(posedge clk);
        done_hold   = 1;
        done_newest = 0;
      end
    end
    done_hold = 0;

    check(rings[0].handed_total == POSTS, $sformatf(
          "%0d of %0d descriptors handed out", rings[0].handed_total, POSTS));
    check(done_reversals > 0, "no descriptor read finished ahead of an older one");

    // Prefetches of the ring follow its posting order
    out_of_order = 0;
    last_post    = -1;
    foreach (prefetch_posts[i]) begin
      if (prefetch_posts[i] < last_post) out_of_order++;
      else last_post = prefetch_posts[i];
    end
    check(out_of_order == 0, $sformatf(
          "%0d of %0d buffer prefetches out of ring order", out_of_order, prefetch_posts.size()));
    check(prefetch_posts.size() >= POSTS, $sformatf(
          "%0d buffer prefetches for %0d descriptors", prefetch_posts.size(), POSTS));
    $display("fill_order: %0d reads answered newest first in %0d batches, %0d prefetches",
             done_reversals, batches, prefetch_posts.size());
    drain(100000);
    check_ring_registers(0);
  endtask

  // A descriptor read that waits for non-posted credits holds back no
  // writeback. The TX ring's read is presented first, then eight RX frames
  // of prefetched descriptors are reported and must be written back.
  function automatic bit read_presented();
    return eg_rd_valid;
  endfunction

  task automatic scenario_np_blocked();
    longint stop_at;
    setup_pairs(1, 1, 1, 6, 1);
    post(0, 32);
    wait_cycles(2000);
    check(reads_waiting() == 0 && rings[0].pending_handout() == 32, "RX descriptors not fetched");

    @(negedge clk);
    np_block = 1;
    post(128, 1);
    stop_at = cycle + 2000;
    while (!read_presented() && cycle < stop_at) @(posedge clk);
    check(read_presented(), "TX descriptor read not presented");

    for (int n = 0; n < 8; n++) begin
      manual_ring    = 0;
      manual_pending = 1;
      while (manual_pending || !ctx_waiting[NUM_CTX-1]) @(posedge clk);
      while (ctx_waiting[NUM_CTX-1]) @(posedge clk);
    end
    stop_at = cycle + 3000;
    while (rings[0].written_total < 8 && cycle < stop_at) @(posedge clk);
    check(rings[0].written_total == 8, $sformatf(
          "%0d of 8 RX descriptors written back while the TX read waits", rings[0].written_total));
    check(mrd_count[128] == 0 && read_presented(), "TX descriptor read taken without credits");
    $display("np_blocked: %0d writebacks left while the read waited", rings[0].written_total);

    @(negedge clk);
    np_block = 0;
    rx_run   = 1;
    tx_run   = 1;
    drain(20000);
    check(mrd_count[128] == 1, "TX descriptor read not sent once credits returned");
    check_ring_registers(0);
    check_ring_registers(128);
  endtask

  // ===========================================================================
  // Bus Master Enable scenarios
  // ===========================================================================

  task automatic set_bus_master(int func, bit value);
    @(negedge clk);
    cfg_func_ctrl.bus_master[func] = value;
  endtask

  // Poll a ring's CTRL until its error bit is set
  task automatic wait_ring_error(int ring, int max_cycles, output logic [63:0] value);
    int pair;
    int field;
    int waited;
    pair   = ring % 128;
    field  = (ring >= 128) ? 5 : 1;
    waited = 0;
    do begin
      wait_cycles(20);
      waited += 20;
      reg_read(0, 0, pair_offset(pair, field), value);
    end while (!value[31] && waited < max_cycles);
    check(value[31], $sformatf("ring %0d not stopped %0d cycles after it was refused", ring,
                               waited));
    if (value[31]) begin
      rings[ring].stopped = 1;
      error_time[ring]    = cycle;
    end
  endtask

  task automatic expect_ring_error_event(int ring);
    irq_expected[rings[ring].func][rings[ring].vector]++;
    irq_frames[rings[ring].func][rings[ring].vector]++;
  endtask

  task automatic check_ring_head(int ring, int expected);
    logic [63:0] value;
    int          field;
    field = (ring >= 128) ? 6 : 2;
    reg_read(0, 0, pair_offset(ring % 128, field), value);
    check(int'(value) == expected, $sformatf("ring %0d HEAD %0d, expected %0d", ring, value,
                                             expected));
  endtask

  // PF rings, whose reads are not translated, with the PF's Bus Master Enable
  // clear: descriptors posted on an RX and a TX ring are never read, and
  // each ring stops with its error bit
  task automatic scenario_bme_pf_read();
    logic [63:0] value;
    setup_pairs(1, 0, 0, 5, 1);
    set_bus_master(0, 0);
    wait_cycles(200);
    expect_ring_error_event(0);
    expect_ring_error_event(128);
    post(0, 2);
    post(128, 2);
    wait_ring_error(128, 3000, value);
    check(value[8] && !value[30], $sformatf("ring 128 CTRL %h after its refused read", value));
    wait_ring_error(0, 3000, value);
    check(value[8] && !value[30], $sformatf("ring 0 CTRL %h after its refused read", value));
    wait_cycles(500);
    check(mrd_count[0] == 0 && mrd_count[128] == 0, $sformatf(
          "%0d RX and %0d TX descriptor reads of the PF without Bus Master Enable",
          mrd_count[0], mrd_count[128]));
    check(rings[0].handed_total == 0 && rings[128].handed_total == 0,
          "descriptor handed out from a ring whose read was refused");
    check_ring_head(0, 0);
    check_ring_head(128, 0);
  endtask

  // A PF RX ring's writeback waits for the coalescing timer while the PF's
  // Bus Master Enable is cleared. It is not sent, HEAD stays, the ring stops
  // and the frames count as VF disabled.
  task automatic scenario_bme_pf_wb();
    logic   [63:0] value;
    longint        stop_at;
    reg_write(0, 0, 20'h2_6000, 64'd4000);
    wb_timer = 4000;
    setup_pairs(1, 0, 0, 5, 0);
    rx_run = 1;
    post(0, 6);
    stop_at = cycle + 3000;
    while ((rings[0].handed_total < 6 || rx_reports.size() > 0 || rx_done_valid)
           && cycle < stop_at) begin
      @(posedge clk);
    end
    check(rings[0].handed_total == 6 && rx_reports.size() == 0, "RX frames not all reported");
    rx_run = 0;
    wait_cycles(20);
    check(rings[0].written_total == 0, "writeback sent before the timer");
    set_bus_master(0, 0);
    expect_ring_error_event(0);
    wait_ring_error(0, 6000, value);
    wait_cycles(200);
    check(rings[0].written_total == 0, "writeback of the PF without Bus Master Enable");
    check_ring_head(0, 0);
    check(count_seen[0][CNT_DROP_VF_DISABLED] == reported_ok_ring[0]
          && count_seen[0][CNT_RX_DELIVERED] == 0, $sformatf(
          "%0d of %0d frames counted as VF disabled, %0d delivered",
          count_seen[0][CNT_DROP_VF_DISABLED], reported_ok_ring[0],
          count_seen[0][CNT_RX_DELIVERED]));
    $display("bme_pf_wb: %0d frames of status 0 counted as VF disabled", reported_ok_ring[0]);
  endtask

  // Two VF RX rings: VF 2's descriptor read is refused by translation, and
  // VF 1's is translated before its Bus Master Enable clears and refused
  // at the tag request. Both rings end alike.
  task automatic scenario_bme_vf_read();
    logic   [63:0] value [2];
    longint        stop_at;
    xlate_wait = 300;
    setup_pairs(2, 2, 1, 5, 0);
    expect_ring_error_event(0);
    expect_ring_error_event(1);

    set_bus_master(2, 0);
    wait_cycles(20);
    post(1, 2);
    wait_ring_error(1, 3000, value[1]);

    post(0, 2);
    stop_at = cycle + 2000;
    while (!xlate_asked[1] && cycle < stop_at) @(posedge clk);
    check(xlate_asked[1], "VF 1 descriptor read not translated");
    wait_cycles(20);
    set_bus_master(1, 0);
    wait_ring_error(0, 3000, value[0]);
    wait_cycles(500);
    check(xlate_ok_count[1] > 0 && xlate_ok_count[2] == 0, $sformatf(
          "translations answered: %0d of VF 1, %0d of VF 2", xlate_ok_count[1], xlate_ok_count[2]));

    // The rings differ in their vector only
    check((value[0] & ~64'hFF_0000) == (value[1] & ~64'hFF_0000), $sformatf(
          "ring CTRL %h after a refused tag, %h after a refused translation", value[0], value[1]));
    check(mrd_count[0] == 0 && mrd_count[1] == 0, $sformatf(
          "descriptor reads without Bus Master Enable: %0d of VF 1, %0d of VF 2",
          mrd_count[0], mrd_count[1]));
    check_ring_head(0, 0);
    check_ring_head(1, 0);
  endtask

  // The PF's Bus Master Enable clears during traffic on eight PF ring pairs,
  // whose interrupts are off. The monitor holds every request to its bound.
  task automatic scenario_bme_traffic();
    string  trigger;
    int     at;
    longint stop_at;
    for (int q = 0; q < 8; q++) begin
      assign_pair(q, 0, q);
      enable_ring(q, 7, 64'h10_0000 + 64'(q) * 64'h1_0000, q % 8, 0);
      enable_ring(q + 128, 7, 64'h90_0000 + 64'(q) * 64'h1_0000, (q + 1) % 8, 0);
      rx_rings.push_back(q);
      tx_rings.push_back(q + 128);
    end
    rx_run = 1;
    tx_run = 1;
    if (!$value$plusargs("BME_AT=%d", at)) at = 3000;
    fork
      traffic(100000, at);
    join_none
    wait_cycles(at);

    // The clear is timed from the unit's own picks, so that requests meet
    // it at the latest cycles that the bound allows: a tag request loaded in
    // the cycle before, or a writeback picked in the same cycle
    if (!$value$plusargs("BME_TRIGGER=%s", trigger)) trigger = "tag";
    stop_at = cycle + 4000;
    begin
      bit loaded_before;
      bit hit;
      loaded_before = 1;
      hit           = 0;
      while (!hit && cycle < stop_at) begin
        @(negedge clk);
        if (trigger == "wb") begin
          hit = dut.u_wb.payload_read && dut.u_wb.func_q[dut.u_wb.send_pick] == '0;
        end else begin
          hit = dut.u_fetch.alloc_valid_q && !loaded_before;
        end
        loaded_before = dut.u_fetch.alloc_valid_q;
      end
      check(hit, {"no ", trigger, " pick to time the clear from"});
    end
    func_stopped[0] = 1;
    rx_run          = 0;
    cfg_func_ctrl.bus_master[0] = 1'b0;
    stop_at = cycle + 4000;
    while (cycle < stop_at) @(posedge clk);
    disable fork;
    check(blocked_last > 0, "no request was in flight when Bus Master Enable cleared");
  endtask

  // The reset acknowledge of VF 1 stays up while PF frames are counted
  task automatic scenario_reset_hold();
    int victim;
    int waited;
    int dropped;
    victim = 1;
    setup_pairs(8, 2, 0, 7, 1);
    rx_run = 1;
    tx_run = 1;
    traffic(40, 20000);

    func_stopped[victim] = 1;
    for (int k = rx_reports.size() - 1; k >= 0; k--) begin
      if (rings[rx_reports[k].report.ring].func == victim) rx_reports.delete(k);
    end
    for (int k = tx_reports.size() - 1; k >= 0; k--) begin
      if (rings[tx_reports[k].report.ring].func == victim) tx_reports.delete(k);
    end
    cfg_func_ctrl.quiesce_req[victim] = 1'b1;
    waited = 0;
    while (!quiesce_ack[victim] && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(quiesce_ack[victim], "quiesce not acknowledged");
    cfg_func_ctrl.quiesced[victim] = 1'b1;
    begin
      bit busy;
      do begin
        busy = 0;
        for (int t = 0; t < tag_count; t++) if (tags[t].allocated && tags[t].func == victim) busy = 1;
        @(posedge clk);
      end while (busy);
    end

    // The PF's frames drain first, so the acknowledge can rise
    drain(100000);
    wait_cycles(200);
    cfg_func_ctrl.reset_req[victim] = 1'b1;
    waited = 0;
    while (!reset_ack[victim] && waited < 2048) begin
      @(posedge clk);
      waited++;
    end
    check(reset_ack[victim], "reset not acknowledged within 2048 cycles");

    // PF traffic while the request stays
    for (int r = 0; r < NUM_RINGS; r++) rings[r].posted_total = 0;
    dropped = 0;
    fork
      traffic(60, 6000);
      begin
        for (int n = 0; n < 6000; n++) begin
          @(posedge clk);
          if (!reset_ack[victim]) dropped++;
        end
      end
    join
    check(dropped == 0, $sformatf("reset acknowledge of function %0d down in %0d cycles of its request",
                                  victim, dropped));
    cfg_func_ctrl.quiesce_req[victim] = 1'b0;
    cfg_func_ctrl.quiesced[victim]    = 1'b0;
    cfg_func_ctrl.reset_req[victim]   = 1'b0;
    wait_cycles(4);
    check(!quiesce_ack[victim] && !reset_ack[victim], "acknowledges held after the reset");
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (rings[r].enabled && rings[r].func == victim) begin
        rings[r].enabled = 0;
        rings[r].clear();
        irq_expected[victim] = '{default: 0};
        irq_frames[victim]   = '{default: 0};
      end
    end
    drain(100000);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  longint watchdog;
  bit     outcomes_settle;

  initial begin
    string scenario;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("LATENCY=%d", latency_max)) latency_max = 120;
    if (!$value$plusargs("LATENCY_MIN=%d", latency_min)) latency_min = 4;
    if (!$value$plusargs("DONE_LATENCY=%d", done_latency_max)) done_latency_max = latency_max;
    if (!$value$plusargs("SLOW_FUNCS=%d", slow_funcs)) slow_funcs = 0;
    if (!$value$plusargs("SLOW_LATENCY=%d", slow_latency)) slow_latency = latency_max;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 2000000;
    if (!$value$plusargs("XLATE_HOLD=%d", xlate_hold_max)) xlate_hold_max = 0;
    if (!$value$plusargs("WB_WAIT_LIMIT=%d", wb_wait_limit)) wb_wait_limit = 0;
    xlate_hold_left = 0;
    xlate_holds     = 0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "traffic";
    // Scenarios whose interrupts are writeback events alone, in commit order
    irq_count_check = scenario inside {"traffic", "single"};
    // Scenarios that end with every reported frame written back or dropped
    outcomes_settle = scenario inside {"traffic", "single", "errors", "reset", "pf_flr",
                                       "wb_fault", "flr_pending", "bme_pf_wb", "reset_hold"};
    $display("queue manager of %0d pairs and %0d chunks, scenario %s", PAIRS, POOL_CHUNKS, scenario);
    for (int r = 0; r < NUM_RINGS; r++) rings[r] = new();
    read_error_ring          = -1;
    fault_ring               = -1;
    wb_fault_ring            = -1;
    wb_fault_status          = XL_OK;
    wb_timer                 = 256;
    wb_wait_longest          = 0;
    wb_wait_ring             = -1;
    cycle                    = 0;
    cfg_func_ctrl            = '0;
    cfg_func_ctrl.enable     = '1;
    cfg_func_ctrl.bus_master = '1;
    reg_req_valid            = 1'b0;
    reg_req                  = '0;
    desc_req_valid           = 1'b0;
    tx_hold                  = '0;
    done_hold                = 0;
    np_block                 = 0;
    xlate_wait               = 0;
    blocked_last             = 0;
    done_newest              = 0;
    empty_expected           = 0;
    read_order               = 0;
    done_order_max           = -1;
    done_reversals           = 0;
    rst_n                    = 1'b0;
    wait_cycles(5);
    #1;
    rst_n = 1'b1;
    wait_cycles(5);

    // A short coalescing time brings rings back to the write engine soon
    // after their commit
    if ($value$plusargs("WB_TIMER=%d", wb_timer)) reg_write(0, 0, 20'h2_6000, 64'(wb_timer));

    case (scenario)
      "traffic":    scenario_traffic();
      "single":     scenario_single();
      "errors":     scenario_errors();
      "idle":       scenario_idle();
      "registers":  scenario_registers();
      "reset":      scenario_reset();
      "pf_flr":     scenario_pf_flr();
      "rate":       scenario_rate();
      "isolation":  scenario_isolation();
      "tx_hold":    scenario_tx_hold();
      "fill_order": scenario_fill_order();
      "np_blocked": scenario_np_blocked();
      "wb_fault":   scenario_wb_fault();
      "flr_pending": scenario_flr_pending();
      "bme_pf_read": scenario_bme_pf_read();
      "bme_pf_wb":   scenario_bme_pf_wb();
      "bme_vf_read": scenario_bme_vf_read();
      "reset_hold":  scenario_reset_hold();
      "bme_traffic": scenario_bme_traffic();
      default:      fail({"unknown scenario ", scenario});
    endcase

    // Every pin and tag is returned, every interrupt was raised
    wait_cycles(500);
    if (scenario == "traffic" || scenario == "single" || scenario == "fill_order") begin
      int missing;
      missing = 0;
      foreach (pages_needed[i]) if (!prefetched.exists(pages_needed[i])) missing++;
      check(missing == 0, $sformatf(
            "%0d of %0d buffer pages handed out were never prefetched", missing, pages_needed.size()
            ));
      $display("buffer pages handed out %0d, all prefetched", pages_needed.size());
      // A TX prefetch that finds the queue full is dropped, which a slow
      // translation port makes common, so the bound holds at full ready only
      missing = 0;
      foreach (tx_pages_needed[i]) if (!prefetched.exists(tx_pages_needed[i])) missing++;
      if (ready_pct == 100)
        check(missing * 10 <= tx_pages_needed.size(), $sformatf(
              "%0d of %0d TX buffer pages handed out were never prefetched",
              missing,
              tx_pages_needed.size()
              ));
      $display("TX buffer pages handed out %0d, %0d not prefetched", tx_pages_needed.size(),
               missing);
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      check(count_seen[f][CNT_RX_DELIVERED] == delivered_expected[f], $sformatf(
            "function %0d counted %0d delivered, %0d written back with status 0", f,
            count_seen[f][CNT_RX_DELIVERED], delivered_expected[f]));
      if (outcomes_settle) begin
        check(count_total[f] == reported_ok[f], $sformatf(
              "function %0d has %0d outcomes counted for %0d frames reported", f, count_total[f],
              reported_ok[f]));
      end
    end
    for (int p = 0; p < 64; p++)
    check(!pin_held[p], $sformatf("pin of context %0d not released", p));
    for (int t = 0; t < tag_count; t++) begin
      check(!tags[t].allocated || !tags[t].done_sent, $sformatf("tag %0d not released", t));
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int v = 0; v < PF_VECTORS; v++) begin
        if (irq_expected[f][v] != 0)
          fail($sformatf("%0d interrupts missing on %0d/%0d", irq_expected[f][v], f, v));
        else if (irq_frames[f][v] != 0)
          fail(
            $sformatf(
            "interrupts on %0d/%0d count %0d frames fewer than written back", f, v, irq_frames[f][v]
            ));
      end
    end
    if (blocked_last > 0) begin
      $display("Bus Master Enable: last request of a blocked function in its clear's cycle + %0d",
               blocked_last - 1);
    end
    $display("writeback wait: longest %0d cycles from a report to its writeback, ring %0d",
             wb_wait_longest, wb_wait_ring);
    $display("checks %0d, hand-outs %0d, empty %0d, disabled %0d, interrupts %0d, prefetches %0d",
             checks, handout_ok_count, empty_count, disabled_count, irq_seen, prefetch_count);
    if (xlate_hold_max > 0) begin
      $display("translation port held %0d times for up to %0d cycles", xlate_holds, xlate_hold_max);
      check(xlate_holds > 0, "translation port never held");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
