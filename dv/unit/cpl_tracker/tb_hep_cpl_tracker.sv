// =============================================================================
// tb_hep_cpl_tracker.sv : tags, reassembly, errors and timeouts
// =============================================================================

module tb_hep_cpl_tracker
  import hep_pkg::*;
#(
  parameter int TX_TAGS   = CPL_TX_TAGS,
  parameter int DESC_TAGS = 32,
  parameter int WALK_TAGS = 16,
  parameter int TX_LINES  = CPL_TX_LINES,
  parameter int FUNCS     = NUM_FUNC
);

  // ===========================================================================
  // Clock, reset, design
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int TAGS = TX_TAGS + DESC_TAGS + WALK_TAGS;
  localparam int SWEEP_BOUND = 2 * NUM_TAGS + 8;
  localparam int NOTICE_SLACK = 8;

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          cpl_valid;
  tlp_beat_t                     cpl_beat;
  cpl_hdr_t                      cpl_hdr;
  logic                          err_valid;
  err_event_t                    err;
  logic                          abort_valid;
  logic                          abort_target;
  logic           [  FUNC_W-1:0] abort_func;
  logic                          sent_valid;
  logic           [   TAG_W-1:0] sent_tag;
  logic                          drop_valid;
  logic           [   TAG_W-1:0] drop_tag;
  logic           [NUM_FUNC-1:0] outstanding;
  func_ctrl_t                    cfg_func_ctrl;
  logic           [NUM_FUNC-1:0] quiesce_ack;
  logic           [NUM_FUNC-1:0] reset_ack;
  logic                          alloc_valid   [NUM_CPL_CLIENTS];
  tag_alloc_req_t                alloc         [NUM_CPL_CLIENTS];
  logic                          alloc_ready   [NUM_CPL_CLIENTS];
  logic           [   TAG_W-1:0] alloc_tag     [NUM_CPL_CLIENTS];
  logic                          done_valid    [NUM_CPL_CLIENTS];
  read_done_t                    done          [NUM_CPL_CLIENTS];
  logic                          rd_valid      [NUM_CPL_CLIENTS];
  cpl_rd_req_t                   rd            [NUM_CPL_CLIENTS];
  logic                          rd_data_valid [NUM_CPL_CLIENTS];
  logic           [  DATA_W-1:0] rd_data       [NUM_CPL_CLIENTS];
  logic                          release_valid [NUM_CPL_CLIENTS];
  logic           [   TAG_W-1:0] release_tag   [NUM_CPL_CLIENTS];
  reg_req_t                      reg_req;
  logic                          reg_req_valid;
  logic                          reg_rsp_valid;
  reg_rsp_t                      reg_rsp;

  always #2 clk = ~clk;

  hep_cpl_tracker #(
    .TX_TAGS  (TX_TAGS),
    .DESC_TAGS(DESC_TAGS),
    .WALK_TAGS(WALK_TAGS),
    .TX_LINES (TX_LINES),
    .FUNCS    (FUNCS)
  ) dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tlprx_cpl_valid         (cpl_valid),
    .tlprx_cpl_beat          (cpl_beat),
    .tlprx_cpl_hdr           (cpl_hdr),
    .tlptx_cpl_sent_valid    (sent_valid),
    .tlptx_cpl_sent_tag      (sent_tag),
    .tlptx_cpl_drop_valid    (drop_valid),
    .tlptx_cpl_drop_tag      (drop_tag),
    .cpl_cfg_err_valid       (err_valid),
    .cpl_cfg_err             (err),
    .cpl_cfg_abort_valid     (abort_valid),
    .cpl_cfg_abort_target    (abort_target),
    .cpl_cfg_abort_func      (abort_func),
    .cpl_cfg_outstanding     (outstanding),
    .cfg_func_ctrl           (cfg_func_ctrl),
    .cpl_cfg_quiesce_ack     (quiesce_ack),
    .cpl_cfg_reset_ack       (reset_ack),
    .client_cpl_alloc_valid  (alloc_valid),
    .client_cpl_alloc        (alloc),
    .cpl_client_alloc_ready  (alloc_ready),
    .cpl_client_alloc_tag    (alloc_tag),
    .cpl_client_done_valid   (done_valid),
    .cpl_client_done         (done),
    .client_cpl_rd_valid     (rd_valid),
    .client_cpl_rd           (rd),
    .cpl_client_rd_data_valid(rd_data_valid),
    .cpl_client_rd_data      (rd_data),
    .client_cpl_release_valid(release_valid),
    .client_cpl_release_tag  (release_tag),
    .mmio_reg_req            (reg_req),
    .mmio_reg_req_valid      (reg_req_valid),
    .reg_mmio_rsp_valid      (reg_rsp_valid),
    .reg_mmio_rsp            (reg_rsp)
  );

  // ===========================================================================
  // Host memory: the byte at an address is a hash of it
  // ===========================================================================

  function automatic logic [7:0] memory_byte(logic [63:0] address);
    logic [63:0] mixed;
    mixed = address * 64'h9E37_79B9_7F4A_7C15;
    return mixed[39:32] ^ mixed[7:0];
  endfunction

  // ===========================================================================
  // Reads in flight, keyed by tag
  // ===========================================================================

  typedef enum {
    FATE_OK,
    FATE_POISON,
    FATE_UR,
    FATE_CA,
    FATE_DROP,
    FATE_UNSENT
  } fate_e;

  typedef struct {
    bit           active;
    int           client;
    logic [63:0]  address;
    int           length;
    int           lines;
    fate_e        fate;
    read_status_e expected;
    longint       issued;
    longint       sent_at;
    longint       dropped_at;
    longint       done_at;
    int           func;
    int           poisoned_sent;
    int           poisoned_logged;
  } read_t;

  read_t  reads                             [NUM_TAGS];
  int     errors;
  int     checks;
  int     reads_total;
  int     reads_started;
  int     clients_running = NUM_CPL_CLIENTS;
  int     reads_done;
  int     split_pct;
  int     error_pct;
  int     drop_pct;
  int     unsent_pct;
  int     sent_delay;
  int     withdrawn_seen;
  int     latency;
  int     timeout_cycles;
  bit     reorder;
  bit     late_reuse;
  longint cycle;
  int     max_in_use;
  int     unexpected_sent;
  int     unexpected_seen;
  int     timeouts_seen;
  bit     late_random;
  int     strays_waiting;
  bit     poison_all;
  int     poisoned_seen;
  int     timeouts_met;
  int     timeouts_logged                   [NUM_FUNC];
  int     timeouts_by_func                  [NUM_FUNC];
  int     aborts_logged                     [NUM_FUNC] [2];
  int     aborts_by_func                    [NUM_FUNC] [2];

  always @(posedge clk) cycle++;

  // ===========================================================================
  // Completion stream: TLPs queued per tag, sent one beat a cycle
  // ===========================================================================

  typedef struct {
    cpl_hdr_t   header;
    logic [7:0] payload[$];
    longint     due;
    int         tag;
  } completion_t;

  completion_t pending[$];

  // Build the completions of one read: split at 64-byte boundaries chosen
  // at random, each with its own byte count and lower address.
  task automatic queue_completions(int tag);
    read_t  r;
    int     offset;
    longint due;
    r   = reads[tag];
    due = cycle + latency + $urandom_range(0, latency / 4);
    if (r.fate inside {FATE_DROP, FATE_UNSENT}) return;
    if (r.fate == FATE_UR || r.fate == FATE_CA) begin
      completion_t c;
      c.header            = '0;
      c.header.tag        = TAG_W'(tag);
      c.header.status     = r.fate == FATE_UR ? CPL_UR : CPL_CA;
      c.header.byte_count = 12'(r.length);
      c.header.lower_addr = r.address[6:0];
      c.header.length_dw  = '0;
      c.due               = due;
      c.tag               = tag;
      pending.push_back(c);
      return;
    end
    offset = 0;
    while (offset < r.length) begin
      completion_t        c;
      logic        [63:0] start;
      int                 chunk;
      int                 dword_start;
      int                 dwords;
      start = r.address + offset;
      chunk = r.length - offset;
      // Split at a 64-byte address boundary after at least one byte
      if ($urandom_range(0, 99) < split_pct) begin
        int to_boundary;
        to_boundary = 64 - int'(start[5:0]);
        to_boundary += 64 * $urandom_range(0, 3);
        if (to_boundary < chunk) chunk = to_boundary;
      end
      dword_start         = int'(start[1:0]);
      dwords              = (dword_start + chunk + 3) / 4;
      c.header            = '0;
      c.header.tag        = TAG_W'(tag);
      c.header.status     = CPL_SC;
      c.header.byte_count = 12'(r.length - offset);
      c.header.lower_addr = start[6:0];
      c.header.length_dw  = 10'(dwords);
      c.header.poisoned   = r.fate == FATE_POISON && (offset == 0 || poison_all);
      if (c.header.poisoned) reads[tag].poisoned_sent++;
      for (int b = 0; b < dwords * 4; b++) begin
        c.payload.push_back(memory_byte({start[63:2], 2'b00} + 64'(b)));
      end
      c.due = due;
      c.tag = tag;
      pending.push_back(c);
      offset += chunk;
    end
  endtask

  // Send one completion TLP: 3 DW header in bytes 0..11, payload after it.
  // Byte 10 of the header holds the tag, so that a logged header names it.
  task automatic send_completion(completion_t c);
    int total;
    int beats;
    total = 12 + c.payload.size();
    beats = (total + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int b = 0; b < beats; b++) begin
      @(posedge clk);
      #1;
      cpl_valid       = 1'b1;
      cpl_beat        = '0;
      cpl_beat.sop    = b == 0;
      cpl_beat.eop    = b == beats - 1;
      cpl_beat.eop_dw = 4'(((total - 1) % BEAT_BYTES) / 4);
      cpl_hdr         = c.header;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        int position;
        position = b * BEAT_BYTES + i;
        if (position >= 12 && position - 12 < c.payload.size()) begin
          cpl_beat.data[i*8+:8] = c.payload[position-12];
        end else if (position == 10) begin
          cpl_beat.data[i*8+:8] = 8'(c.header.tag);
        end else if (position < 12) begin
          cpl_beat.data[i*8+:8] = 8'(position);
        end
      end
    end
    @(posedge clk);
    #1;
    cpl_valid = 1'b0;
  endtask

  // Sender: picks the oldest due completion, or any due one when reordering,
  // while keeping the completions of one tag in address order.
  initial begin
    cpl_valid = 1'b0;
    cpl_beat  = '0;
    cpl_hdr   = '0;
    @(posedge rst_n);
    forever begin
      int pick;
      pick = -1;
      for (int i = 0; i < pending.size(); i++) begin
        bit older_same_tag;
        older_same_tag = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (pending[j].tag == pending[i].tag) older_same_tag = 1'b1;
        end
        if (pending[i].due <= cycle && !older_same_tag) begin
          pick = i;
          if (!reorder || $urandom_range(0, 2) == 0) break;
        end
      end
      if (pick >= 0) begin
        completion_t c;
        c = pending[pick];
        pending.delete(pick);
        send_completion(c);
      end else begin
        @(posedge clk);
      end
    end
  end

  // ===========================================================================
  // Egress: sent and drop notices
  // ===========================================================================
  // A read leaves after a random delay and its completions are queued from
  // then. A read of fate FATE_UNSENT never leaves. It is held at egress for
  // longer than CPL_TIMEOUT when the test sets one, and then dropped.

  typedef struct {
    int     tag;
    longint due;
  } notice_t;

  notice_t sent_queue[$];
  notice_t drop_queue[$];

  function automatic int notice_due(notice_t queue[$]);
    foreach (queue[i]) begin
      if (queue[i].due <= cycle) return i;
    end
    return -1;
  endfunction

  task automatic schedule_notice(int tag);
    if (reads[tag].fate == FATE_UNSENT) begin
      int hold;
      hold = (timeout_cycles != 0) ? $urandom_range(timeout_cycles + 1, 2 * timeout_cycles)
           : $urandom_range(50, 400);
      drop_queue.push_back('{tag: tag, due: cycle + longint'(hold)});
    end else begin
      sent_queue.push_back('{tag: tag, due: cycle + longint'($urandom_range(1, sent_delay))});
    end
  endtask

  initial begin
    sent_valid = 1'b0;
    sent_tag   = '0;
    drop_valid = 1'b0;
    drop_tag   = '0;
    @(posedge rst_n);
    forever begin
      int pick;
      @(posedge clk);
      #1;
      sent_valid = 1'b0;
      drop_valid = 1'b0;
      pick       = notice_due(sent_queue);
      if (pick >= 0) begin
        int tag;
        tag = sent_queue[pick].tag;
        sent_queue.delete(pick);
        sent_valid          = 1'b1;
        sent_tag            = TAG_W'(tag);
        reads[tag].sent_at  = cycle;
        queue_completions(tag);
      end
      pick = notice_due(drop_queue);
      if (pick >= 0) begin
        int tag;
        tag = drop_queue[pick].tag;
        drop_queue.delete(pick);
        drop_valid            = 1'b1;
        drop_tag              = TAG_W'(tag);
        reads[tag].dropped_at = cycle;
      end
    end
  end

  // ===========================================================================
  // Clients
  // ===========================================================================

  function automatic int lines_touched(logic [63:0] address, int length);
    return int'((address[5:0] + length + 63) / 64);
  endfunction

  task automatic client_read(int client);
    logic  [63:0] address;
    int           length;
    fate_e        fate;
    int           roll;
    int           tag;
    case (client)
      CPL_CLIENT_XLATE: begin
        address = {$urandom(), $urandom()} & 64'h000F_FFFF_FFFF_FFF8;
        length  = 8;
      end
      CPL_CLIENT_QMGR: begin
        address = {$urandom(), $urandom()} & 64'h000F_FFFF_FFFF_FF80;
        length  = 16 * $urandom_range(1, 8);
      end
      default: begin
        // Inside one 512-byte block, as TX DMA splits its reads
        int start_in_block;
        address        = {$urandom(), $urandom()} & 64'h000F_FFFF_FFFF_FE00;
        start_in_block = $urandom_range(0, 511);
        length         = $urandom_range(1, 512 - start_in_block);
        address += 64'(start_in_block);
      end
    endcase
    roll = $urandom_range(0, 99);
    fate = FATE_OK;
    if (roll < unsent_pct) fate = FATE_UNSENT;
    else if (roll < unsent_pct + drop_pct) fate = FATE_DROP;
    else if (roll < unsent_pct + drop_pct + error_pct && poison_all) fate = FATE_POISON;
    else if (roll < unsent_pct + drop_pct + error_pct) fate = fate_e'($urandom_range(1, 3));
    start_read(client, address, length, fate, tag);
  endtask

  task automatic start_read(int client, logic [63:0] address, int length, fate_e fate,
                            output int tag);
    int lines;
    lines = lines_touched(address, length);

    @(posedge clk);
    #1;
    alloc_valid[client]    = 1'b1;
    alloc[client].func     = FUNC_W'($urandom_range(0, FUNCS - 1));
    alloc[client].lines    = READ_LINES_W'(lines);
    alloc[client].reserved = 1'b0;
    @(posedge clk);
    while (!alloc_ready[client]) @(posedge clk);
    tag = int'(alloc_tag[client]);
    #1;
    alloc_valid[client] = 1'b0;
    if (reads[tag].active) begin
      $error("tag %0d granted while still in use", tag);
      errors++;
    end
    if (tag >= TAGS) begin
      $error("tag %0d past the %0d tags", tag, TAGS);
      errors++;
    end
    if (client == CPL_CLIENT_DMA_TX && (tag < 0 || tag >= TX_TAGS)) begin
      $error("TX tag %0d outside the TX range", tag);
      errors++;
    end
    reads[tag].active          = 1'b1;
    reads[tag].client          = client;
    reads[tag].address         = address;
    reads[tag].length          = length;
    reads[tag].lines           = lines;
    reads[tag].fate            = fate;
    reads[tag].issued          = cycle;
    reads[tag].sent_at         = 0;
    reads[tag].dropped_at      = 0;
    reads[tag].done_at         = 0;
    reads[tag].func            = int'(alloc[client].func);
    reads[tag].poisoned_sent   = 0;
    reads[tag].poisoned_logged = 0;
    case (fate)
      FATE_OK:     reads[tag].expected = RD_OK;
      FATE_POISON: reads[tag].expected = RD_POISON;
      FATE_UR:     reads[tag].expected = RD_UR;
      FATE_CA:     reads[tag].expected = RD_CA;
      FATE_UNSENT: reads[tag].expected = RD_WITHDRAWN;
      default:     reads[tag].expected = RD_TIMEOUT;
    endcase
    reads_started++;
    schedule_notice(tag);
  endtask

  // A completion with the whole byte count of a read, data as host memory
  // holds it at that address, due now
  task automatic queue_stray(int tag, logic [63:0] address, int length);
    completion_t c;
    c.header            = '0;
    c.header.tag        = TAG_W'(tag);
    c.header.status     = CPL_SC;
    c.header.byte_count = 12'(length);
    c.header.lower_addr = address[6:0];
    c.header.length_dw  = 10'((int'(address[1:0]) + length + 3) / 4);
    for (int b = 0; b < c.header.length_dw * 4; b++) begin
      c.payload.push_back(memory_byte({address[63:2], 2'b00} + 64'(b)));
    end
    c.due = cycle;
    c.tag = 1000 + tag;
    pending.push_back(c);
  endtask

  for (genvar c = 0; c < NUM_CPL_CLIENTS; c++) begin : g_client
    initial begin
      alloc_valid[c]   = 1'b0;
      alloc[c]         = '0;
      rd_valid[c]      = 1'b0;
      rd[c]            = '0;
      release_valid[c] = 1'b0;
      release_tag[c]   = '0;
      @(posedge rst_n);
      repeat (300) @(posedge clk);
      while (!late_reuse && reads_started < reads_total) begin
        client_read(c);
        repeat ($urandom_range(0, 3)) @(posedge clk);
      end
      clients_running--;
    end
  end

  // ===========================================================================
  // Done events: check status and data, then release
  // ===========================================================================

  typedef struct {
    int client;
    int tag;
  } finished_t;

  finished_t finished[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        if (done_valid[c]) begin
          int tag;
          tag = int'(done[c].tag);
          checks++;
          if (!reads[tag].active || reads[tag].client != c) begin
            $error("done for tag %0d that client %0d did not hold", tag, c);
            errors++;
          end else if (done[c].status != reads[tag].expected) begin
            $error("tag %0d: status %s, expected %s", tag, done[c].status.name(),
                   reads[tag].expected.name());
            errors++;
          end else begin
            if (done[c].status inside {RD_UR, RD_CA}) begin
              int target;
              target = (done[c].status == RD_CA) ? 1 : 0;
              aborts_by_func[reads[tag].func][target]++;
            end
            if (reads[tag].fate == FATE_UNSENT) begin
              // A withdrawn read ends by its drop notice, with no AER report
              withdrawn_seen++;
              if (reads[tag].dropped_at == 0) begin
                $error("tag %0d: done before its drop notice, %0d cycles after the grant", tag,
                       cycle - reads[tag].issued);
                errors++;
              end
              if (dut.quarantine_q[tag]) begin
                $error("withdrawn tag %0d in quarantine", tag);
                errors++;
              end
            end else if (done[c].status == RD_TIMEOUT) begin
              timeouts_seen++;
              timeouts_by_func[reads[tag].func]++;
              if (!dut.quarantine_q[tag]) begin
                $error("timed-out tag %0d not in quarantine", tag);
                errors++;
              end
              // Counted from the sent notice, never from the grant
              if (timeout_cycles != 0 && (reads[tag].sent_at == 0
                  || cycle < reads[tag].sent_at + timeout_cycles
                  || cycle > reads[tag].sent_at + timeout_cycles + SWEEP_BOUND + NOTICE_SLACK)) begin
                $error("tag %0d: timeout %0d cycles after its sent notice, CPL_TIMEOUT %0d", tag,
                       cycle - reads[tag].sent_at, timeout_cycles);
                errors++;
              end
            end
            // Every poisoned completion of the read is logged before its done
            if (reads[tag].poisoned_logged != reads[tag].poisoned_sent) begin
              $error("tag %0d: %0d poisoned completions logged, %0d sent", tag,
                     reads[tag].poisoned_logged, reads[tag].poisoned_sent);
              errors++;
            end
            reads[tag].done_at = cycle;
            if (c == CPL_CLIENT_XLATE && done[c].status == RD_OK) begin
              for (int b = 0; b < 8; b++) begin
                if (done[c].first_qword[b*8+:8] != memory_byte(reads[tag].address + 64'(b))) begin
                  $error("walk tag %0d: first qword byte %0d wrong", tag, b);
                  errors++;
                  break;
                end
              end
            end
            finished.push_back('{client: c, tag: tag});
          end
        end
      end
    end
  end

  // Reader: one finished read at a time, lines read back and compared
  initial begin
    @(posedge rst_n);
    forever begin
      if (finished.size() == 0) begin
        @(posedge clk);
      end else begin
        finished_t f;
        read_t     r;
        bit        send_stray;
        f = finished.pop_front();
        r = reads[f.tag];
        if (r.expected == RD_OK && f.client != CPL_CLIENT_XLATE) begin
          for (int line = 0; line < r.lines; line++) begin
            @(posedge clk);
            #1;
            rd_valid[f.client] = 1'b1;
            rd[f.client].tag   = TAG_W'(f.tag);
            rd[f.client].line  = 3'(line);
            @(posedge clk);
            #1;
            rd_valid[f.client] = 1'b0;
            @(posedge clk);
            #1;
            if (!rd_data_valid[f.client]) begin
              $error("read data of tag %0d not valid two cycles after the request", f.tag);
              errors++;
            end
            for (int b = 0; b < 64; b++) begin
              logic [63:0] address;
              address = {r.address[63:6], 6'b0} + 64'(line * 64 + b);
              if (address >= r.address && address < r.address + 64'(r.length)) begin
                checks++;
                if (rd_data[f.client][b*8+:8] != memory_byte(address)) begin
                  $error(
                    "tag %0d line %0d byte %0d: %02h, expected %02h (address %0h, start %0h, length %0d)",
                    f.tag, line, b, rd_data[f.client][b*8+:8], memory_byte(address), address,
                    r.address, r.length);
                  errors++;
                  break;
                end
              end
            end
          end
        end
        // Release
        @(posedge clk);
        #1;
        reads[f.tag].active     = 1'b0;
        release_valid[f.client] = 1'b1;
        release_tag[f.client]   = TAG_W'(f.tag);
        @(posedge clk);
        #1;
        release_valid[f.client] = 1'b0;
        // A dropped read may still get a late completion after its timeout.
        // It comes within half a timeout, inside the quarantine of the tag,
        // with data that a newer read of the same tag would take for its own.
        // It is counted as waiting before the read is counted done, so that
        // the end of the test waits for it.
        send_stray              = late_random && r.fate == FATE_DROP && $urandom_range(0, 1) == 0;
        if (send_stray) strays_waiting++;
        reads_done++;
        if (send_stray) begin
          int gap;
          gap = $urandom_range(0, timeout_cycles / 2);
          unexpected_sent++;
          // The thread keeps its own copies, because f, r and gap are
          // static and the next finished read overwrites them
          fork
            automatic int          stray_gap = gap;
            automatic int          stray_tag = f.tag;
            automatic logic [63:0] stray_address = r.address ^ 64'h1_0000;
            automatic int          stray_length = r.length;
            begin
              repeat (stray_gap) @(posedge clk);
              queue_stray(stray_tag, stray_address, stray_length);
              strays_waiting--;
            end
          join_none
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid && err.kind == ERR_UNEXPECTED_CPL) unexpected_seen++;
  end

  // Poisoned completions are logged under the function of their read, with
  // the header of the completion
  always @(posedge clk) begin
    if (rst_n && err_valid && err.kind == ERR_POISONED) begin
      int tag;
      tag = int'(err.header[87:80]);
      checks++;
      poisoned_seen++;
      if (tag >= NUM_TAGS || !reads[tag].active || reads[tag].fate != FATE_POISON) begin
        $error("poisoned completion logged for tag %0d, which has no poisoned read", tag);
        errors++;
      end else if (int'(err.func) != reads[tag].func) begin
        $error("poisoned completion of tag %0d logged under function %0d, read of %0d", tag,
               err.func, reads[tag].func);
        errors++;
      end else if (err.header[7:0] != 8'h00 || err.header[95:88] != 8'h0B) begin
        $error("poisoned completion of tag %0d logged with header %032h", tag, err.header);
        errors++;
      end else begin
        reads[tag].poisoned_logged++;
      end
    end
    if (rst_n && err_valid && err.kind == ERR_CPL_TIMEOUT && int'(err.func) < NUM_FUNC) begin
      timeouts_logged[err.func]++;
    end
    // A timeout that meets a completion error is held for a later cycle
    if (rst_n && dut.sweep_take && dut.cpl_error) timeouts_met++;
    if (rst_n && abort_valid && int'(abort_func) < NUM_FUNC) begin
      aborts_logged[abort_func][abort_target]++;
    end
  end

  // ===========================================================================
  // Register reads
  // ===========================================================================

  task automatic register_read(logic [19:0] offset, logic vf_bar, output logic [63:0] data);
    int wait_cycles;
    @(posedge clk);
    #1;
    reg_req             = '0;
    reg_req.offset      = offset;
    reg_req.vf_bar      = vf_bar;
    reg_req.byte_enable = '1;
    reg_req_valid       = 1'b1;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    wait_cycles   = 0;
    while (!reg_rsp_valid && wait_cycles < REG_READ_MAX_CYCLES) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    data = reg_rsp.rdata;
    if (!reg_rsp_valid) begin
      $error("register read at %05h not answered", offset);
      errors++;
    end
  endtask

  task automatic check_register(logic [19:0] offset, logic vf_bar, logic [63:0] expected);
    logic [63:0] data;
    register_read(offset, vf_bar, data);
    checks++;
    if (data !== expected) begin
      $error("register %05h%s reads %016h, expected %016h", offset, vf_bar ? " (VF BAR)" : "",
             data, expected);
      errors++;
    end
  endtask

  // ===========================================================================
  // Late completion against a reused tag
  // ===========================================================================
  // Descriptor tags are granted lowest first, so with one read in flight at a
  // time every read takes the same tag unless that tag is held back.

  task automatic expect_unexpected(int logged_before, string what);
    repeat (40) @(posedge clk);
    checks++;
    if (unexpected_seen != logged_before + 1) begin
      $error("%s: %0d unexpected completions logged, expected 1", what,
             unexpected_seen - logged_before);
      errors++;
    end
  endtask

  task automatic late_reuse_test();
    logic   [63:0] first_address;
    logic   [63:0] address;
    int            first_tag;
    int            newer_tag;
    int            tag;
    int            logged_before;
    longint        timed_out_at;
    longint        reused_at;
    longint        limit;

    // The host never answers the first read, which times out
    first_address = 64'h0000_0012_3450_0000;
    start_read(CPL_CLIENT_QMGR, first_address, 64, FATE_DROP, first_tag);
    wait (reads_done == 1);
    timed_out_at = reads[first_tag].done_at;

    // Long enough for the retire scan to pass the released tag
    repeat (2 * NUM_TAGS) @(posedge clk);

    // A newer read, then the late completion of the first, with the data the
    // first read asked for, while the newer one is in flight
    logged_before = unexpected_seen;
    address       = 64'h0000_0067_8900_0040;
    start_read(CPL_CLIENT_QMGR, address, 64, FATE_OK, newer_tag);
    checks++;
    if (newer_tag == first_tag) begin
      $error("tag %0d granted again %0d cycles after its timeout", first_tag, cycle - timed_out_at);
      errors++;
    end
    queue_stray(first_tag, first_address, 64);
    expect_unexpected(logged_before, "completion in quarantine, newer read in flight");
    wait (reads_done == 2);

    // Another late completion later in the quarantine
    while (cycle < timed_out_at + timeout_cycles / 2) @(posedge clk);
    logged_before = unexpected_seen;
    queue_stray(first_tag, first_address, 64);
    expect_unexpected(logged_before, "completion late in quarantine");

    // A completion for a tag that was never granted
    logged_before = unexpected_seen;
    queue_stray(TAGS - 1, first_address, 8);
    expect_unexpected(logged_before, "completion for a free tag");

    // Reads one at a time until the first tag is granted again
    reused_at = 0;
    limit     = timed_out_at + timeout_cycles + 4 * NUM_TAGS + 4 * latency;
    while (reused_at == 0 && cycle < limit) begin
      int done_before;
      done_before = reads_done;
      address     = ({$urandom(), $urandom()} & 64'h000F_FFFF_FFFF_FFC0);
      start_read(CPL_CLIENT_QMGR, address, 64, FATE_OK, tag);
      if (tag == first_tag) reused_at = reads[tag].issued;
      wait (reads_done == done_before + 1);
    end
    checks++;
    if (reused_at == 0) begin
      $error("tag %0d not granted again within %0d cycles of its timeout", first_tag,
             limit - timed_out_at);
      errors++;
    end else if (reused_at + 2 < timed_out_at + timeout_cycles) begin
      $error("tag %0d granted again %0d cycles after its timeout, quarantine is %0d", first_tag,
             reused_at - timed_out_at, timeout_cycles);
      errors++;
    end
    $display("late_reuse: tag %0d timed out at %0d, granted again after %0d cycles", first_tag,
             timed_out_at, reused_at - timed_out_at);
    reads_total = reads_started;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    reads_total    = 500;
    split_pct      = 30;
    error_pct      = 0;
    drop_pct       = 0;
    unsent_pct     = 2;
    sent_delay     = 20;
    withdrawn_seen = 0;
    latency        = 200;
    timeout_cycles = 0;
    reorder        = 1'b0;
    errors         = 0;
    checks         = 0;
    reads_started  = 0;
    reads_done     = 0;
    strays_waiting = 0;
    void'($value$plusargs("READS=%d", reads_total));
    void'($value$plusargs("SPLIT_PCT=%d", split_pct));
    void'($value$plusargs("ERROR_PCT=%d", error_pct));
    void'($value$plusargs("DROP_PCT=%d", drop_pct));
    void'($value$plusargs("UNSENT_PCT=%d", unsent_pct));
    void'($value$plusargs("SENT_DELAY=%d", sent_delay));
    void'($value$plusargs("LATENCY=%d", latency));
    void'($value$plusargs("TIMEOUT=%d", timeout_cycles));
    void'($value$plusargs("REORDER=%d", reorder));
    late_reuse    = $test$plusargs("LATE_REUSE");
    poison_all    = $test$plusargs("POISON_ALL");
    poisoned_seen = 0;
    timeouts_met  = 0;
    foreach (timeouts_logged[f]) timeouts_logged[f] = 0;
    foreach (timeouts_by_func[f]) timeouts_by_func[f] = 0;
    foreach (aborts_logged[f, k]) aborts_logged[f][k] = 0;
    foreach (aborts_by_func[f, k]) aborts_by_func[f][k] = 0;
    if (late_reuse && timeout_cycles == 0) timeout_cycles = 2000;
    late_random = !late_reuse;
    foreach (reads[t]) reads[t].active = 1'b0;
    cfg_func_ctrl = '0;
    reg_req       = '0;
    reg_req_valid = 1'b0;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Reset values
    check_register(PF_CPL_BASE, 1'b0, 64'(CPL_TIMEOUT_DEFAULT));
    check_register(PF_CPL_BASE + 20'h8, 1'b0, '0);

    if (timeout_cycles != 0) begin
      @(posedge clk);
      #1;
      reg_req.write       = 1'b1;
      reg_req.offset      = PF_CPL_BASE;
      reg_req.byte_enable = '1;
      reg_req.wdata       = 64'(timeout_cycles);
      reg_req_valid       = 1'b1;
      @(posedge clk);
      #1;
      reg_req_valid = 1'b0;
    end

    if (late_reuse) late_reuse_test();
    // Clients may start a few reads past the total, and a late completion
    // of one of them must still be waited for
    wait (clients_running == 0 && reads_done == reads_started);
    wait (strays_waiting == 0 && pending.size() == 0);
    repeat (latency * 2 + 200) @(posedge clk);
    if (outstanding != '0) begin
      $error("outstanding reads reported after every read finished: %0h", outstanding);
      errors++;
    end
    if (drop_pct > 0 && timeouts_seen == 0) begin
      $error("no timeout seen");
      errors++;
    end
    $display(
      "cpl_tracker: %0d reads, %0d checks, %0d timeouts, %0d withdrawn, %0d/%0d unexpected, %0d errors",
      reads_done, checks, timeouts_seen, withdrawn_seen, unexpected_seen, unexpected_sent, errors);
    if (unsent_pct > 0 && !late_reuse && withdrawn_seen == 0) begin
      $error("no withdrawn read seen");
      errors++;
    end
    if (unexpected_seen < unexpected_sent) begin
      $error("late completions not all reported as unexpected");
      errors++;
    end
    if (error_pct > 0 && poisoned_seen == 0) begin
      $error("no poisoned completion logged");
      errors++;
    end
    $display("cpl_tracker: %0d poisoned completions logged, %0d timeouts met a completion error",
             poisoned_seen, timeouts_met);
    if ($test$plusargs("EXPECT_MEET") && timeouts_met == 0) begin
      $error("no timeout met a completion error");
      errors++;
    end
    // Every UR and CA completion is reported under the function of its read
    foreach (aborts_by_func[f, k]) begin
      checks++;
      if (aborts_logged[f][k] != aborts_by_func[f][k]) begin
        $error("function %0d: %0d %s completions reported, %0d reads ended so", f,
               aborts_logged[f][k], k ? "CA" : "UR", aborts_by_func[f][k]);
        errors++;
      end
    end
    // Every timeout is logged once, under the function of its read
    foreach (timeouts_by_func[f]) begin
      checks++;
      if (timeouts_logged[f] != timeouts_by_func[f]) begin
        $error("function %0d: %0d timeouts logged, %0d reported by done events", f,
               timeouts_logged[f], timeouts_by_func[f]);
        errors++;
      end
    end

    // Status after the last quarantine, and the same offsets through a VF BAR
    if (timeouts_seen > 0) repeat (timeout_cycles + 4 * NUM_TAGS) @(posedge clk);
    check_register(PF_CPL_BASE, 1'b0,
                   64'(timeout_cycles != 0 ? timeout_cycles : CPL_TIMEOUT_DEFAULT));
    check_register(PF_CPL_BASE + 20'h8, 1'b0, {16'b0, 16'(unexpected_seen), 32'b0});
    check_register(PF_CPL_BASE, 1'b1, '0);
    check_register(PF_CPL_BASE + 20'h8, 1'b1, '0);
    if (errors == 0 && checks > reads_total) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: %0d of %0d reads done", reads_done, reads_total);
    $display("TEST FAILED");
    $finish;
  end

endmodule
