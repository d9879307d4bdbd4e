// =============================================================================
// tb_hep_tlp_tx.sv : egress headers, payload, ordering and credits
// =============================================================================

module tb_hep_tlp_tx;
  import hep_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LIVENESS_CYCLES = 600;
  localparam int NUM_CLASS = 3;
  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;

  int unsigned                       stimulus_cycles;
  int unsigned                       ready_pct;
  int unsigned                       data_gap_pct;
  int unsigned                       infinite_mask;
  bit                                starve_enable;
  bit                                quiesce_enable;
  bit                                link_bounce_enable;
  bit                                bounce_busy_enable;
  bit                                throughput_mode;
  bit                                ido_requested;
  int unsigned                       frozen_mode;
  bit                                flicker_enable;
  bit                                bus_master_churn;
  bit                                blind_blocked;
  int unsigned                       min_accept_pct;
  int unsigned                       min_beat_pct;
  int unsigned                       source_mask;
  int unsigned                       weight_rd;
  int unsigned                       weight_wr;
  int unsigned                       weight_cpl;
  int unsigned                       weight_cpld;
  int unsigned                       weight_msg;
  int unsigned                       max_write_bytes;
  int unsigned                       max_read_bytes;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                              clk = 1'b0;
  logic                              rst_n;
  logic             [    DATA_W-1:0] pcie_tx_data;
  logic                              pcie_tx_sop;
  logic                              pcie_tx_eop;
  logic             [DW_INDEX_W-1:0] pcie_tx_eop_dw;
  logic                              pcie_tx_valid;
  logic                              pcie_tx_ready;
  tx_credit_limit_t                  credit_limit;
  logic                              pcie_link_up;
  func_ctrl_t                        func_ctrl;
  logic             [  NUM_FUNC-1:0] quiesce_ack;
  logic             [  NUM_FUNC-1:0] reset_ack;
  logic                              sent_valid;
  logic             [     TAG_W-1:0] sent_tag;
  logic                              drop_valid;
  logic             [     TAG_W-1:0] drop_tag;
  logic                              req_valid          [NUM_EGRESS_SRC];
  egress_req_t                       req                [NUM_EGRESS_SRC];
  logic                              req_ready          [NUM_EGRESS_SRC];
  logic                              data_valid         [NUM_EGRESS_SRC];
  egress_data_t                      data               [NUM_EGRESS_SRC];
  logic                              data_ready         [NUM_EGRESS_SRC];

  always #2 clk = ~clk;

  hep_tlp_tx dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pcie_tx_data           (pcie_tx_data),
    .pcie_tx_sop            (pcie_tx_sop),
    .pcie_tx_eop            (pcie_tx_eop),
    .pcie_tx_eop_dw         (pcie_tx_eop_dw),
    .pcie_tx_valid          (pcie_tx_valid),
    .pcie_tx_ready          (pcie_tx_ready),
    .pcie_tlptx_credit_limit(credit_limit),
    .pcie_link_up           (pcie_link_up),
    .cfg_func_ctrl          (func_ctrl),
    .tlptx_cfg_quiesce_ack  (quiesce_ack),
    .tlptx_cfg_reset_ack    (reset_ack),
    .tlptx_cpl_sent_valid   (sent_valid),
    .tlptx_cpl_sent_tag     (sent_tag),
    .tlptx_cpl_drop_valid   (drop_valid),
    .tlptx_cpl_drop_tag     (drop_tag),
    .src_tlptx_req_valid    (req_valid),
    .src_tlptx_req          (req),
    .tlptx_src_req_ready    (req_ready),
    .src_tlptx_data_valid   (data_valid),
    .src_tlptx_data         (data),
    .tlptx_src_data_ready   (data_ready)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // ===========================================================================
  // Request item
  // ===========================================================================

  class tx_item;
    rand egress_kind_e              kind;
    rand logic         [FUNC_W-1:0] func;
    rand logic         [       7:0] tag;
    rand bit                        wide;
    rand logic         [      63:0] addr;
    rand int unsigned               size_class;
    int unsigned                    byte_count;
    rand logic         [      15:0] cpl_requester_id;
    rand cpl_status_e               cpl_status;
    rand logic         [      11:0] cpl_byte_count;
    rand logic         [       6:0] cpl_lower_addr;
    rand logic         [       2:0] cpl_tc;
    rand logic         [       2:0] cpl_attr;
    rand msg_code_e                 msg_code;
    int unsigned                    w_rd;
    int unsigned                    w_wr;
    int unsigned                    w_cpl;
    int unsigned                    w_cpld;
    int unsigned                    w_msg;
    int unsigned                    write_max;
    int unsigned                    read_max;
    byte unsigned                   payload          [$];
    int unsigned                    source;
    int unsigned                    accept_cycle;
    int unsigned                    take_edge;
    bit                             take_link_ok;
    bit                             take_fits;
    bit                             take_quiesced;
    bit                             dropped;
    bit                             sent;
    bit                             barred;

    constraint c_kind {
      kind dist {
        EG_MEM_RD := w_rd,
        EG_MEM_WR := w_wr,
        EG_CPL    := w_cpl,
        EG_CPL_D  := w_cpld,
        EG_MSG    := w_msg
      };
    }
    constraint c_func {func <= 7'(NUM_VF);}
    constraint c_addr {
      wide -> addr[63:32] != 32'd0;
      !wide -> addr[63:32] == 32'd0;
    }
    constraint c_size_class {
      size_class dist {
        0 := 30,
        1 := 30,
        2 := 30,
        3 := 10
      };
    }
    constraint c_completion {kind == EG_CPL_D -> cpl_status == CPL_SC;}

    // Sizes are drawn here rather than in constraints, so that every solver
    // gives the same mix of short, medium and long requests.
    function void post_randomize();
      int unsigned limit;
      int unsigned low;
      int unsigned high;
      limit = (kind == EG_MEM_RD) ? read_max : write_max;
      case (size_class)
        0: begin
          low  = 1;
          high = 8;
        end
        1: begin
          low  = 9;
          high = 64;
        end
        2: begin
          low  = 65;
          high = 256;
        end
        default: begin
          low  = 257;
          high = 4096;
        end
      endcase
      if (high > limit) high = limit;
      if (low > high) low = 1;
      byte_count = (kind inside {EG_CPL, EG_MSG}) ? 0 : $urandom_range(low, high);
      // Requests stay inside one 4 KB page
      if ((kind inside {EG_MEM_RD, EG_MEM_WR}) && (32'(addr[11:0]) + byte_count > 4096)) begin
        addr[11:0] = 12'(32'(addr[11:0]) % (4096 - byte_count + 1));
      end
      if (kind == EG_CPL_D && cpl_byte_count != 0 && 32'(cpl_byte_count) < byte_count) begin
        cpl_byte_count = 12'(byte_count);
      end
      payload.delete();
      for (int unsigned i = 0; i < byte_count; i++) begin
        payload.push_back(8'($urandom));
      end
    endfunction

    function egress_req_t to_req();
      egress_req_t r;
      r.kind             = kind;
      r.func             = func;
      r.tag              = tag;
      r.addr             = addr;
      r.byte_count       = BYTE_COUNT_W'(byte_count);
      r.cpl_requester_id = cpl_requester_id;
      r.cpl_status       = cpl_status;
      r.cpl_byte_count   = cpl_byte_count;
      r.cpl_lower_addr   = cpl_lower_addr;
      r.cpl_tc           = cpl_tc;
      r.cpl_attr         = cpl_attr;
      r.msg_code         = msg_code;
      return r;
    endfunction

    function int unsigned tlp_class();
      case (kind)
        EG_MEM_RD:        return CLASS_NP;
        EG_CPL, EG_CPL_D: return CLASS_CPL;
        default:          return CLASS_P;
      endcase
    endfunction

    function int unsigned offset();
      return (kind == EG_CPL_D) ? int'(cpl_lower_addr[1:0]) : int'(addr[1:0]);
    endfunction

    // Dwords covered by the payload, from the first to the last enabled byte
    function int unsigned span_dwords();
      int unsigned first_dw;
      int unsigned last_dw;
      first_dw = offset() / 4;
      last_dw  = (offset() + byte_count - 1) / 4;
      return last_dw - first_dw + 1;
    endfunction

    function int unsigned data_credits();
      if (kind inside {EG_MEM_WR, EG_CPL_D}) begin
        return (span_dwords() + 3) / 4;
      end
      return 0;
    endfunction

    function bit counted();
      return kind inside {EG_MEM_RD, EG_MEM_WR, EG_MSG};
    endfunction
  endclass

  // ===========================================================================
  // Link partner credits
  // ===========================================================================

  class credit_partner;
    int unsigned hdr_cap      [NUM_CLASS];
    int unsigned data_cap     [NUM_CLASS];
    int unsigned hdr_received [NUM_CLASS];
    int unsigned data_received[NUM_CLASS];
    int unsigned hdr_released [NUM_CLASS];
    int unsigned data_released[NUM_CLASS];
    int unsigned hdr_used     [NUM_CLASS];
    int unsigned data_used    [NUM_CLASS];
    bit          starved      [NUM_CLASS];
    bit          hdr_infinite [NUM_CLASS];
    bit          data_infinite[NUM_CLASS];

    // Starts the link with fresh buffers. Data buffers hold at least one
    // largest write, or that write could never issue.
    function void link_start(int unsigned infinite);
      for (int c = 0; c < NUM_CLASS; c++) begin
        hdr_cap[c]       = $urandom_range(1, 40);
        data_cap[c]      = $urandom_range(17, 300);
        hdr_received[c]  = 0;
        data_received[c] = 0;
        hdr_released[c]  = 0;
        data_released[c] = 0;
        hdr_used[c]      = 0;
        data_used[c]     = 0;
        starved[c]       = 1'b0;
        hdr_infinite[c]  = infinite[2*c];
        data_infinite[c] = infinite[2*c+1];
      end
    endfunction

    function int unsigned hdr_limit(int c);
      return (hdr_cap[c] + hdr_released[c]) % 256;
    endfunction

    function int unsigned data_limit(int c);
      return (data_cap[c] + data_released[c]) % 4096;
    endfunction

    // The credit test of the PCI Express Base Specification
    function bit fits(int c, int unsigned data_need);
      bit hdr_ok;
      bit data_ok;
      hdr_ok = hdr_infinite[c] || (((hdr_limit(c) - hdr_used[c] - 1) % 256) <= 128);
      data_ok = data_infinite[c] || (data_need == 0) ||
        (((data_limit(c) - data_used[c] - data_need) % 4096) <= 2048);
      return hdr_ok && data_ok;
    endfunction

    function void consume(int c, int unsigned data_need);
      hdr_used[c] += 1;
      data_used[c] += data_need;
    endfunction

    function void receive(int c, int unsigned data_need);
      hdr_received[c] += 1;
      data_received[c] += data_need;
    endfunction

    function void release_some();
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (!starved[c] && ($urandom_range(0, 99) < 30)) begin
          int unsigned step;
          step = $urandom_range(1, 4);
          if (hdr_received[c] - hdr_released[c] < step) step = hdr_received[c] - hdr_released[c];
          hdr_released[c] += step;
          step = $urandom_range(1, 24);
          if (data_received[c] - data_released[c] < step)
            step = data_received[c] - data_released[c];
          data_released[c] += step;
        end
      end
    endfunction

    function tx_credit_limit_t limits();
      tx_credit_limit_t l;
      l.ph       = 8'(hdr_limit(CLASS_P));
      l.pd       = 12'(data_limit(CLASS_P));
      l.nph      = 8'(hdr_limit(CLASS_NP));
      l.npd      = 12'(data_limit(CLASS_NP));
      l.cplh     = 8'(hdr_limit(CLASS_CPL));
      l.cpld     = 12'(data_limit(CLASS_CPL));
      l.ph_inf   = hdr_infinite[CLASS_P];
      l.pd_inf   = data_infinite[CLASS_P];
      l.nph_inf  = hdr_infinite[CLASS_NP];
      l.npd_inf  = data_infinite[CLASS_NP];
      l.cplh_inf = hdr_infinite[CLASS_CPL];
      l.cpld_inf = data_infinite[CLASS_CPL];
      return l;
    endfunction
  endclass

  // ===========================================================================
  // Source with one request port and its payload port
  // ===========================================================================

  class tx_source;
    int unsigned index;
    bit          presenting;
    tx_item      current;
    tx_item      data_queue      [$];
    int unsigned data_beat;
    bit          data_presenting;
    int unsigned waited;
    int unsigned stuck;
    int unsigned blocked_wait;

    function new(int unsigned i);
      index = i;
    endfunction

    function void new_item(bit [NUM_FUNC-1:0] blocked);
      tx_item item;
      item           = new();
      item.w_rd      = weight_rd;
      item.w_wr      = weight_wr;
      item.w_cpl     = weight_cpl;
      item.w_cpld    = weight_cpld;
      item.w_msg     = weight_msg;
      item.write_max = max_write_bytes;
      item.read_max  = max_read_bytes;
      if (!item.randomize()) begin
        check(1'b0, "item randomize failed");
      end
      if (ido_requested) item.cpl_attr[2] = 1'b1;
      // Reads carry tags that are unique among those near egress, so that a
      // drop notice names one read
      if (item.kind == EG_MEM_RD) begin
        item.tag = 8'(read_serial);
        read_serial++;
        barred_tags[item.tag] = 1'b0;
      end
      // Requests of a function in reset are not started, but completions are
      if (item.counted()) begin
        while (blocked[item.func]) begin
          item.func = 7'($urandom_range(0, NUM_VF));
        end
      end
      item.source = index;
      current     = item;
      presenting  = 1'b1;
    endfunction

    function void new_read(int unsigned func);
      tx_item item;
      item           = new();
      item.w_rd      = 1;
      item.w_wr      = 0;
      item.w_cpl     = 0;
      item.w_cpld    = 0;
      item.w_msg     = 0;
      item.write_max = max_write_bytes;
      item.read_max  = max_read_bytes;
      if (!item.randomize()) begin
        check(1'b0, "item randomize failed");
      end
      item.func = 7'(func);
      item.tag  = 8'(read_serial);
      read_serial++;
      barred_tags[item.tag] = 1'b0;
      item.source = index;
      current     = item;
      presenting  = 1'b1;
    endfunction

    function egress_data_t data_beat_value();
      egress_data_t beat;
      tx_item       item;
      item = data_queue[0];
      for (int b = 0; b < BEAT_BYTES; b++) begin
        int unsigned position;
        position          = data_beat * BEAT_BYTES + b;
        beat.data[b*8+:8] = (position < item.byte_count) ? item.payload[position] : 8'($urandom);
      end
      beat.last = ((data_beat + 1) * BEAT_BYTES >= item.byte_count);
      return beat;
    endfunction
  endclass

  // ===========================================================================
  // Stream decoder, written from the TLP layouts of the base specification
  // ===========================================================================

  class tlp_decoder;
    logic [31:0] dwords     [$];
    bit          inside_tlp;

    // Header byte n of the specification is stream byte n
    function byte unsigned header_byte(int n);
      return dwords[n/4][8*(n%4)+:8];
    endfunction

    // Payload byte k of the dword stream after the header, little-endian
    function byte unsigned payload_byte(int header_dwords, int k);
      return dwords[header_dwords+k/4][8*(k%4)+:8];
    endfunction
  endclass

  // ===========================================================================
  // Environment state
  // ===========================================================================

  credit_partner                partner;
  tx_source                     sources              [NUM_EGRESS_SRC];
  tlp_decoder                   decoder;
  tx_item                       expected             [             $];
  int unsigned                  inflight             [      NUM_FUNC];
  bit            [NUM_FUNC-1:0] blocked;
  bit                           sources_paused;
  bit                           link_state;
  bit                           link_up_last;
  int unsigned                  cycle;
  int unsigned                  accepted_total;
  int unsigned                  decoded_total;
  int unsigned                  kind_count           [             5];
  int unsigned                  posted_while_blocked;
  int unsigned                  quiesce_rounds;
  int unsigned                  link_bounces;
  int unsigned                  fall_takes;
  int unsigned                  beats_total;
  int unsigned                  window_cycles;
  int unsigned                  window_accepts;
  int unsigned                  window_beats;
  int unsigned                  offsets_seen;
  int unsigned                  wide_seen;
  int unsigned                  ido_completions;
  int unsigned                  read_serial;
  int unsigned                  edges;
  bit            [NUM_FUNC-1:0] blocked_history      [8];
  tx_item                       taken_reads          [             $];
  tx_item                       barred_reads         [             $];
  bit                           barred_tags          [           256];
  tx_item                       all_reads            [             $];
  int unsigned                  other_accepts_before;
  tx_item                       sop_read;
  int unsigned                  reads_dropped;
  int unsigned                  reads_sent;
  int unsigned                  longest_blocked_wait;

  // Quiesce sequencer
  typedef enum int {
    Q_IDLE,
    Q_WAIT_ACK,
    Q_QUIESCED,
    Q_WAIT_RESET,
    Q_RELEASED
  } quiesce_state_e;
  quiesce_state_e                q_state;
  int unsigned                   q_func;
  int unsigned                   q_timer;
  bit             [NUM_FUNC-1:0] presented_last;
  bit             [NUM_FUNC-1:0] quiesce_ack_last;

  // ===========================================================================
  // Expected TLP against the decoded one
  // ===========================================================================

  function automatic void compare(tx_item item);
    int unsigned        hdr_dw;
    int unsigned        fmt;
    int unsigned        tlp_type;
    int unsigned        length;
    int unsigned        want_length;
    int unsigned        total;
    bit          [ 3:0] want_first;
    bit          [ 3:0] want_last;
    logic        [63:0] address;
    string              id;

    id = $sformatf(
      "TLP %0d (source %0d, kind %s, func %0d, addr %h, bytes %0d)",
      decoded_total,
      item.source,
      item.kind.name(),
      item.func,
      item.addr,
      item.byte_count
    );
    fmt = decoder.header_byte(0) >> 5;
    tlp_type = decoder.header_byte(0) & 8'h1f;
    hdr_dw = fmt[0] ? 4 : 3;
    length = ((decoder.header_byte(2) & 3) << 8) | decoder.header_byte(3);
    if (length == 0 && fmt[1]) length = 1024;

    // Fmt and type
    case (item.kind)
      EG_MEM_RD: check(fmt == (item.wide ? 1 : 0) && tlp_type == 0, {id, ": fmt/type"});
      EG_MEM_WR: check(fmt == (item.wide ? 3 : 2) && tlp_type == 0, {id, ": fmt/type"});
      EG_CPL:    check(fmt == 0 && tlp_type == 5'b01010, {id, ": fmt/type"});
      EG_CPL_D:  check(fmt == 2 && tlp_type == 5'b01010, {id, ": fmt/type"});
      default:   check(fmt == 1 && tlp_type == 5'b10000, {id, ": fmt/type"});
    endcase

    // TD, EP, TC and attributes
    check((decoder.header_byte(2) & 8'hc0) == 0, {id, ": TD or EP set"});
    if (item.kind inside {EG_CPL, EG_CPL_D}) begin
      // ID-based ordering is clear, relaxed ordering and no-snoop are copied
      check(((decoder.header_byte(1) >> 4) & 7) == item.cpl_tc, {id, ": completion TC"});
      check(decoder.header_byte(1) [2] == 1'b0, {id, ": completion ID-based ordering"});
      check(decoder.header_byte(2) [5:4] == item.cpl_attr[1:0], {
            id, ": completion relaxed ordering or no-snoop"});
      if (item.cpl_attr[2]) ido_completions++;
    end else begin
      check((decoder.header_byte(1) & 8'h74) == 0 && (decoder.header_byte(2) & 8'h30) == 0, {
            id, ": TC or attributes set"});
    end

    // Length and size on the stream
    if (item.kind inside {EG_MEM_RD, EG_MEM_WR, EG_CPL_D}) begin
      want_length = item.span_dwords();
    end else begin
      want_length = 0;
    end
    if (item.kind == EG_MEM_RD) begin
      check((length == want_length) || (length == 0 && want_length == 1024), $sformatf(
            "%s: length %0d, want %0d", id, length, want_length));
    end else begin
      check(length == want_length, $sformatf("%s: length %0d, want %0d", id, length, want_length));
    end
    total = hdr_dw + ((item.kind inside {EG_MEM_WR, EG_CPL_D}) ? want_length : 0);
    check(decoder.dwords.size() == total, $sformatf(
          "%s: %0d dwords on the stream, want %0d", id, decoder.dwords.size(), total));
    if (decoder.dwords.size() != total) return;

    // Requester ID, tag, byte enables and address of a request
    if (item.kind inside {EG_MEM_RD, EG_MEM_WR}) begin
      bit [7:0] mask[$];
      check({decoder.header_byte(4), decoder.header_byte(5)} == {func_ctrl.bus, 1'b0, item.func}, {
            id, ": requester ID"});
      check(decoder.header_byte(6) == item.tag, {id, ": tag"});
      // Enabled bytes per dword of the span
      for (int d = 0; d < want_length; d++) mask.push_back(0);
      for (int unsigned b = 0; b < item.byte_count; b++) begin
        int unsigned position;
        position                     = item.offset() + b;
        mask[position/4][position%4] = 1'b1;
      end
      want_first = mask[0][3:0];
      want_last  = (want_length == 1) ? 4'b0000 : mask[want_length-1][3:0];
      check((decoder.header_byte(7) & 4'hf) == want_first, $sformatf(
            "%s: first BE %h, want %h", id, decoder.header_byte(7) & 4'hf, want_first));
      check((decoder.header_byte(7) >> 4) == want_last, $sformatf(
            "%s: last BE %h, want %h", id, decoder.header_byte(7) >> 4, want_last));
      if (hdr_dw == 4) begin
        address = {
          decoder.header_byte(8),
          decoder.header_byte(9),
          decoder.header_byte(10),
          decoder.header_byte(11),
          decoder.header_byte(12),
          decoder.header_byte(13),
          decoder.header_byte(14),
          decoder.header_byte(15) & 8'hfc
        };
        check(decoder.header_byte(15) [1:0] == 2'b00, {id, ": address reserved bits"});
      end else begin
        address = {
          32'd0,
          decoder.header_byte(8),
          decoder.header_byte(9),
          decoder.header_byte(10),
          decoder.header_byte(11) & 8'hfc
        };
      end
      check(address == {item.addr[63:2], 2'b00}, $sformatf("%s: address %h", id, address));
    end

    // Completions
    if (item.kind inside {EG_CPL, EG_CPL_D}) begin
      check({decoder.header_byte(4), decoder.header_byte(5)} == {func_ctrl.bus, 1'b0, item.func}, {
            id, ": completer ID"});
      check((decoder.header_byte(6) >> 5) == item.cpl_status, {id, ": status"});
      check(decoder.header_byte(6) [4] == 1'b0, {id, ": BCM"});
      check({decoder.header_byte(6) [3:0], decoder.header_byte(7)} == item.cpl_byte_count, {
            id, ": byte count"});
      check({decoder.header_byte(8), decoder.header_byte(9)} == item.cpl_requester_id, {
            id, ": requester ID"});
      check(decoder.header_byte(10) == item.tag, {id, ": tag"});
      check(decoder.header_byte(11) == {1'b0, item.cpl_lower_addr}, {id, ": lower address"});
    end

    // Messages
    if (item.kind == EG_MSG) begin
      check({decoder.header_byte(4), decoder.header_byte(5)} == {func_ctrl.bus, 1'b0, item.func}, {
            id, ": requester ID"});
      check(decoder.header_byte(7) == item.msg_code, {id, ": message code"});
      for (int n = 8; n < 16; n++) begin
        check(decoder.header_byte(n) == 0, {id, ": message routing bytes"});
      end
    end

    // Payload bytes behind the header and the byte offset
    if (item.kind inside {EG_MEM_WR, EG_CPL_D}) begin
      int unsigned bad;
      bad = 0;
      for (int unsigned b = 0; b < item.byte_count; b++) begin
        if (decoder.payload_byte(hdr_dw, item.offset() % 4 + b) != item.payload[b]) bad++;
      end
      check(bad == 0, $sformatf("%s: %0d payload bytes differ", id, bad));
    end
  endfunction

  // ===========================================================================
  // Sampling at the clock edge
  // ===========================================================================

  // Bookkeeping of a request that egress accepted, with the checks made in
  // the cycle in which it was taken
  function automatic void accept_item(tx_item item);
    tx_source src;
    int       c;
    src = sources[item.source];
    c   = item.tlp_class();
    check(item.take_link_ok, $sformatf(
          "source %0d accepted with the link down in the cycle before", item.source));
    check(item.take_fits, $sformatf(
          "source %0d accepted %s beyond the credit limit", item.source, item.kind.name()));
    if (item.counted()) begin
      check(!item.take_quiesced, $sformatf(
            "function %0d request accepted after its quiesce point", item.func));
      inflight[item.func]++;
    end
    partner.consume(c, item.data_credits());
    expected.push_back(item);
    if (item.kind inside {EG_MEM_WR, EG_CPL_D}) src.data_queue.push_back(item);
    accepted_total++;
    kind_count[item.kind]++;
    if (item.offset() != 0) offsets_seen++;
    if (item.wide && item.kind inside {EG_MEM_RD, EG_MEM_WR}) wide_seen++;
  endfunction

  function automatic bit blocked_at(int unsigned edge_number, int unsigned func);
    if (edge_number + 8 <= edges || edge_number > edges) return 1'b0;
    return blocked_history[edge_number%8][func];
  endfunction

  function automatic void sample ();
    int unsigned accepts;
    int unsigned drops;
    tx_item      taken_now[$];

    edges++;
    blocked_history[edges%8] = func_ctrl.quiesce_req | ~func_ctrl.bus_master;

    // Sent notice of the read whose header beat left in the cycle before
    if (sop_read != null) begin
      check(sent_valid && sent_tag == sop_read.tag, $sformatf(
            "read tag %0d left without its sent notice", sop_read.tag));
      check(!sop_read.sent && !sop_read.dropped, $sformatf(
            "read tag %0d has a second notice", sop_read.tag));
      sop_read.sent = 1'b1;
      reads_sent++;
    end else begin
      check(!sent_valid, "sent notice without a read on the stream");
    end
    sop_read = null;

    // Reads taken in the cycle before are either accepted or withdrawn, and
    // only the drop notice tells. A withdrawal has its notice in the next
    // cycle.
    drops   = 0;
    accepts = other_accepts_before;
    foreach (taken_reads[i]) begin
      tx_item item;
      item = taken_reads[i];
      if (drop_valid && drop_tag == item.tag) begin
        drops++;
        item.dropped = 1'b1;
        reads_dropped++;
        check(blocked_at(item.take_edge - 2, item.func), $sformatf(
              "read tag %0d of function %0d withdrawn, not blocked two cycles before", item.tag,
              item.func));
      end else begin
        accepts++;
        accept_item(item);
      end
    end

    // A read taken while its function is blocked is withdrawn or dropped
    // after acceptance, with its notice within three cycles of the take
    for (int i = barred_reads.size() - 1; i >= 0; i--) begin
      tx_item item;
      item = barred_reads[i];
      if (drop_valid && drop_tag == item.tag) begin
        drops++;
        item.dropped = 1'b1;
        reads_dropped++;
        if (edges - item.take_edge == 1) begin
          check(blocked_at(item.take_edge - 2, item.func), $sformatf(
                "read tag %0d of function %0d withdrawn, not blocked two cycles before", item.tag,
                item.func));
        end
        barred_reads.delete(i);
      end else begin
        if (edges - item.take_edge == 1) accepts++;
        check(edges - item.take_edge < 3, $sformatf(
              "read tag %0d of blocked function %0d has no drop notice", item.tag, item.func));
        if (edges - item.take_edge >= 3) barred_reads.delete(i);
      end
    end
    check(drops == 32'(drop_valid), $sformatf(
          "drop notice (tag %0d) for no read taken or dropped", drop_tag));
    check(accepts <= 1, "more than one acceptance in a cycle");
    window_accepts += accepts;
    taken_reads.delete();

    // Takes of this cycle. Reads wait for the drop notice, the rest are
    // accepted now, in the one order of the link.
    other_accepts_before = 0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      tx_source src;
      src = sources[s];
      if (req_valid[s] && req_ready[s]) begin
        tx_item item;
        int     c;
        item               = src.current;
        c                  = item.tlp_class();
        item.accept_cycle  = cycle;
        item.take_edge     = edges;
        // One request can still be taken in the cycle in which the link falls
        item.take_link_ok  = link_up_last;
        if (link_up_last && !pcie_link_up) fall_takes++;
        item.take_fits     = partner.fits(c, item.data_credits());
        item.take_quiesced = func_ctrl.quiesced[item.func];
        if (c == CLASS_P && (blocked_class(CLASS_NP) || blocked_class(CLASS_CPL))) begin
          posted_while_blocked++;
        end
        if (item.kind == EG_MEM_RD && blocked_at(edges, item.func)) begin
          item.barred = 1'b1;
          barred_tags[item.tag] = 1'b1;
          barred_reads.push_back(item);
          all_reads.push_back(item);
        end else if (item.kind == EG_MEM_RD) begin
          taken_reads.push_back(item);
          all_reads.push_back(item);
        end else begin
          other_accepts_before++;
          accept_item(item);
        end
        src.presenting   = 1'b0;
        src.waited       = 0;
        src.stuck        = 0;
        src.blocked_wait = 0;
      end else if (req_valid[s]) begin
        // A request whose class has credits is served in bounded time
        if (link_state && partner.fits(src.current.tlp_class(), src.current.data_credits())) begin
          src.waited++;
          check(src.waited < LIVENESS_CYCLES, $sformatf(
                "source %0d waited %0d cycles with credits", s, src.waited));
        end else begin
          src.waited = 0;
        end
        src.stuck++;
        // A read whose function was blocked in the cycle before is in the
        // withdrawal round robin, whatever the credits and the link
        if (src.current.kind == EG_MEM_RD && blocked_at(edges - 1, src.current.func)) begin
          src.blocked_wait++;
          if (src.blocked_wait > longest_blocked_wait) longest_blocked_wait = src.blocked_wait;
          check(src.blocked_wait <= NUM_EGRESS_SRC, $sformatf(
                "source %0d read of blocked function %0d not withdrawn in %0d cycles", s,
                src.current.func, src.blocked_wait));
        end else begin
          src.blocked_wait = 0;
        end
      end
    end
    // Payload beats
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      tx_source src;
      src = sources[s];
      if (data_valid[s] && data_ready[s]) begin
        if (data[s].last) begin
          void'(src.data_queue.pop_front());
          src.data_beat = 0;
        end else begin
          src.data_beat++;
        end
        src.data_presenting = 1'b0;
      end
    end

    // TX stream
    if (pcie_tx_valid && pcie_tx_ready) begin
      int unsigned last_dw;
      beats_total++;
      window_beats++;
      check(pcie_tx_sop == !decoder.inside_tlp, "sop out of place");
      if (pcie_tx_sop) decoder.dwords.delete();
      if (pcie_tx_sop && (pcie_tx_data[7:0] & 8'hdf) == 8'h00) begin
        check(!barred_tags[pcie_tx_data[55:48]], $sformatf(
              "read tag %0d of a blocked function on the stream", pcie_tx_data[55:48]));
      end
      if (pcie_tx_sop && expected.size() != 0 && expected[0].kind == EG_MEM_RD) begin
        sop_read = expected[0];
        check(!sop_read.dropped, $sformatf("withdrawn read tag %0d on the stream", sop_read.tag));
      end
      last_dw = pcie_tx_eop ? pcie_tx_eop_dw : BEAT_DW - 1;
      for (int d = 0; d <= last_dw; d++) decoder.dwords.push_back(pcie_tx_data[d*32+:32]);
      decoder.inside_tlp = !pcie_tx_eop;
      if (pcie_tx_eop) begin
        if (expected.size() == 0) begin
          check(1'b0, "TLP on the stream that was never accepted");
        end else begin
          tx_item item;
          item = expected.pop_front();
          compare(item);
          partner.receive(item.tlp_class(), item.data_credits());
          if (item.counted()) inflight[item.func]--;
        end
        decoded_total++;
      end
    end else if (decoder.inside_tlp) begin
      check(pcie_tx_valid, "idle beat inside a TLP");
    end

    // Acknowledges mean that nothing of the function is held inside
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (quiesce_ack[f]) begin
        check(inflight[f] == 0 && !presented_last[f], $sformatf(
              "function %0d acknowledged with %0d TLPs inside%s", f, inflight[f],
              presented_last[f] ? " and a request presented" : ""));
        // A read presented after the acknowledge breaks the source's side
        // of the quiesce, so only the rise is checked against notices
        if (!quiesce_ack_last[f]) begin
          foreach (barred_reads[i]) begin
            check(barred_reads[i].func != f, $sformatf(
                  "function %0d acknowledged before the drop notice of read tag %0d", f,
                  barred_reads[i].tag));
          end
        end
      end
    end
    quiesce_ack_last = quiesce_ack;
    link_up_last     = pcie_link_up;
    presented_last = '0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      if (req_valid[s] && !(req_valid[s] && req_ready[s]) && sources[s].current.counted()) begin
        presented_last[sources[s].current.func] = 1'b1;
      end
    end
  endfunction

  function automatic bit blocked_class(int c);
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      if (sources[s].presenting && sources[s].current.tlp_class() == c && !partner.fits(
          c, sources[s].current.data_credits()
        )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Driving between clock edges
  // ===========================================================================

  function automatic void drive(bit stimulus_on);
    // Credits
    partner.release_some();
    if (starve_enable && ($urandom_range(0, 999) < 4)) begin
      int c;
      c                  = $urandom_range(0, NUM_CLASS - 1);
      partner.starved[c] = !partner.starved[c];
    end

    // Requests
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      tx_source src;
      src = sources[s];
      if (!src.presenting && stimulus_on && !sources_paused && source_mask[s] && ($urandom_range(
          0, 99
        ) < (throughput_mode ? 100 : 40))) begin
        src.new_item(blocked);
      end
      req_valid[s] = src.presenting;
      req[s]       = src.presenting ? src.current.to_req() : egress_req_t'($urandom);
    end

    // Payload, with gaps
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      tx_source src;
      src = sources[s];
      if (!src.data_presenting && src.data_queue.size() != 0 && $urandom_range(
          0, 99
        ) >= data_gap_pct) begin
        src.data_presenting = 1'b1;
        data[s]             = src.data_beat_value();
      end
      data_valid[s] = src.data_presenting;
    end

    pcie_tx_ready = ($urandom_range(0, 99) < ready_pct);
    pcie_link_up  = link_state;
    // Limits are meaningless while the link is down
    if (link_state) begin
      credit_limit = partner.limits();
    end else begin
      logic [$bits(tx_credit_limit_t)-1:0] noise;
      noise        = {$urandom, $urandom, $urandom};
      credit_limit = noise;
    end
  endfunction

  // ===========================================================================
  // Quiesce sequence of one function at a time
  // ===========================================================================

  function automatic void quiesce_step();
    bit presented;
    presented = 1'b0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      if (sources[s].presenting && sources[s].current.counted() &&
          sources[s].current.func == q_func) begin
        presented = 1'b1;
      end
    end
    case (q_state)
      Q_IDLE: begin
        if ($urandom_range(0, 999) < 5) begin
          q_func                        = $urandom_range(1, NUM_VF);
          blocked[q_func]               = 1'b1;
          func_ctrl.quiesce_req[q_func] = 1'b1;
          q_state                       = Q_WAIT_ACK;
          q_timer                       = 0;
        end
      end
      Q_WAIT_ACK: begin
        q_timer++;
        check(q_timer < 5000, $sformatf("no quiesce acknowledge for function %0d", q_func));
        if (quiesce_ack[q_func] && !presented) begin
          func_ctrl.quiesced[q_func] = 1'b1;
          q_state                    = Q_QUIESCED;
          q_timer                    = $urandom_range(20, 200);
        end
      end
      Q_QUIESCED: begin
        if (q_timer == 0) begin
          func_ctrl.reset_req[q_func] = 1'b1;
          q_state                     = Q_WAIT_RESET;
          q_timer                     = 0;
        end else begin
          q_timer--;
        end
      end
      Q_WAIT_RESET: begin
        q_timer++;
        check(q_timer < 5000, $sformatf("no reset acknowledge for function %0d", q_func));
        if (reset_ack[q_func]) begin
          func_ctrl.quiesce_req[q_func] = 1'b0;
          func_ctrl.quiesced[q_func]    = 1'b0;
          func_ctrl.reset_req[q_func]   = 1'b0;
          q_state                       = Q_RELEASED;
          q_timer                       = 0;
        end
      end
      default: begin
        q_timer++;
        if (q_timer == 2) begin
          check(!quiesce_ack[q_func] && !reset_ack[q_func], $sformatf(
                "function %0d acknowledges held after release", q_func));
          blocked[q_func] = 1'b0;
          quiesce_rounds++;
          q_state = Q_IDLE;
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Link bounce
  // ===========================================================================

  // The link falls once the block is idle, or with +BOUNCE_BUSY in half of the
  // bounces while sources still present and TLPs still leave

  int unsigned bounce_state;
  int unsigned bounce_timer;
  bit          bounce_busy;

  function automatic void bounce_step();
    case (bounce_state)
      0: begin
        if ($urandom_range(0, 9999) < 8) begin
          sources_paused = 1'b1;
          bounce_busy    = bounce_busy_enable && ($urandom_range(0, 1) != 0);
          bounce_state   = 1;
        end
      end
      1: begin
        bit idle;
        idle = (expected.size() == 0);
        for (int s = 0; s < NUM_EGRESS_SRC; s++) idle &= !sources[s].presenting;
        if (idle || bounce_busy) begin
          link_state     = 1'b0;
          sources_paused = 1'b0;
          bounce_timer   = $urandom_range(5, 60);
          bounce_state   = 2;
        end
      end
      // A request taken in the cycle of the fall still leaves. The link comes
      // back only after it has, so that the partner's new counts start clean.
      default: begin
        if (bounce_timer != 0) begin
          bounce_timer--;
        end else if (expected.size() == 0 && taken_reads.size() == 0) begin
          infinite_mask = $urandom_range(0, 3) == 0 ? $urandom_range(0, 63) : 0;
          partner.link_start(infinite_mask);
          link_state   = 1'b1;
          bounce_state = 0;
          link_bounces++;
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Reads held without non-posted credits
  // ===========================================================================

  // A read that has waited for a credit is blocked by quiesce_req (mode 1)
  // or by clearing Bus Master Enable (mode 2). It must be withdrawn two
  // cycles later when no other source holds a read of its function, and the
  // quiesce acknowledge must follow.
  typedef enum int {
    F_FIND,
    F_WAIT_DROP,
    F_WAIT_ACK,
    F_WAIT_RESET
  } frozen_state_e;

  localparam int STUCK_CYCLES = 100;

  frozen_state_e frozen_state;
  tx_item        frozen_item;
  int unsigned   frozen_func;
  int unsigned   frozen_edge;
  int unsigned   frozen_timer;
  int unsigned   frozen_rounds;
  bit            frozen_alone;

  function automatic void frozen_step();
    frozen_timer++;
    case (frozen_state)
      F_FIND: begin
        for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
          if (frozen_state == F_FIND && sources[s].presenting &&
              sources[s].current.kind == EG_MEM_RD && sources[s].stuck >= STUCK_CYCLES) begin
            frozen_item  = sources[s].current;
            frozen_func  = frozen_item.func;
            frozen_state = F_WAIT_DROP;
          end
        end
        if (frozen_state == F_WAIT_DROP) begin
          frozen_alone = 1'b1;
          for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
            if (sources[s].presenting && sources[s].current != frozen_item &&
                sources[s].current.counted() && sources[s].current.func == frozen_func) begin
              frozen_alone = 1'b0;
            end
          end
          blocked[frozen_func] = 1'b1;
          if (frozen_mode == 1) begin
            func_ctrl.quiesce_req[frozen_func] = 1'b1;
          end else begin
            func_ctrl.bus_master[frozen_func] = 1'b0;
          end
          // The block is seen at the next edge
          frozen_edge  = edges + 1;
          frozen_timer = 0;
        end
      end
      F_WAIT_DROP: begin
        if (frozen_item.dropped) begin
          if (frozen_alone) begin
            check(frozen_item.take_edge == frozen_edge + 2, $sformatf(
                  "held read withdrawn %0d cycles after the block, want 2",
                  frozen_item.take_edge - frozen_edge));
          end
          if (frozen_mode == 2) func_ctrl.quiesce_req[frozen_func] = 1'b1;
          frozen_state = F_WAIT_ACK;
          frozen_timer = 0;
        end else begin
          check(!frozen_item.sent, "held read sent while non-posted credits are frozen");
          check(frozen_timer < 20, $sformatf(
                "held read of function %0d not withdrawn", frozen_func));
          if (frozen_item.sent || frozen_timer >= 20) $finish;
        end
      end
      F_WAIT_ACK: begin
        if (quiesce_ack[frozen_func]) begin
          func_ctrl.quiesced[frozen_func]  = 1'b1;
          func_ctrl.reset_req[frozen_func] = 1'b1;
          frozen_state                     = F_WAIT_RESET;
          frozen_timer                     = 0;
        end else begin
          check(frozen_timer < 40, $sformatf(
                "no quiesce acknowledge for function %0d after its read was withdrawn",
                frozen_func));
          if (frozen_timer >= 40) $finish;
        end
      end
      default: begin
        if (reset_ack[frozen_func]) begin
          func_ctrl.quiesce_req[frozen_func] = 1'b0;
          func_ctrl.quiesced[frozen_func]    = 1'b0;
          func_ctrl.reset_req[frozen_func]   = 1'b0;
          func_ctrl.bus_master[frozen_func]  = 1'b1;
          blocked[frozen_func]               = 1'b0;
          frozen_rounds++;
          frozen_state = F_FIND;
        end else begin
          check(frozen_timer < 40, $sformatf("no reset acknowledge for function %0d", frozen_func));
          if (frozen_timer >= 40) $finish;
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Quiesce requests that come and go while a read waits
  // ===========================================================================

  // Pulses of one to three cycles on the function of a waiting read. The
  // notices and the withdrawal rule are checked in sample().
  int unsigned flicker_func;
  int unsigned flicker_timer;
  int unsigned flicker_pulses;
  bit          flicker_active;

  function automatic void flicker_step();
    // Sources start no request of the function while its quiesce_req is set,
    // and see the request one cycle late as through a register of their own
    blocked[flicker_func] = func_ctrl.quiesce_req[flicker_func];

    if (!flicker_active) begin
      for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
        if (!flicker_active && sources[s].presenting && sources[s].current.kind == EG_MEM_RD &&
            sources[s].stuck >= 20 && $urandom_range(0, 9) == 0) begin
          flicker_active = 1'b1;
          flicker_func   = sources[s].current.func;
          flicker_timer  = $urandom_range(0, 4);
          flicker_pulses = $urandom_range(1, 5);
        end
      end
    end else if (flicker_timer != 0) begin
      flicker_timer--;
    end else if (func_ctrl.quiesce_req[flicker_func]) begin
      func_ctrl.quiesce_req[flicker_func] = 1'b0;
      flicker_pulses--;
      flicker_timer  = $urandom_range(0, 6);
      flicker_active = (flicker_pulses != 0);
      quiesce_rounds++;
    end else begin
      func_ctrl.quiesce_req[flicker_func] = 1'b1;
      flicker_timer                       = $urandom_range(0, 2);
    end
  endfunction

  // ===========================================================================
  // Blocked read behind an open one on a blind grant
  // ===========================================================================

  // Source 0 presents a read of an open function and, in the cycle after it
  // is taken, a read of a function whose Bus Master Enable was cleared 40
  // cycles before. The link partner starts
  // each round with exactly two non-posted header credits and returns none,
  // so a third read goes only if the dropped one gave its credit back.
  typedef enum int {
    B_SETTLE,
    B_FIRST,
    B_SECOND,
    B_GAP,
    B_THIRD
  } blind_state_e;

  localparam int BLIND_ROUNDS = 4;

  blind_state_e blind_state;
  int unsigned  blind_timer;
  int unsigned  blind_rounds;
  int unsigned  blind_func;
  tx_item       blind_items[3];

  function automatic void blind_step();
    tx_source src;
    src = sources[0];
    blind_timer++;
    case (blind_state)
      B_SETTLE: begin
        partner.starved[CLASS_NP] = 1'b0;
        if (expected.size() == 0 && !src.presenting &&
            partner.hdr_released[CLASS_NP] == partner.hdr_received[CLASS_NP] &&
            partner.hdr_used[CLASS_NP] == partner.hdr_received[CLASS_NP]) begin
          partner.starved[CLASS_NP] = 1'b1;
          blind_func = 1 + blind_rounds * 5;
          func_ctrl.bus_master[blind_func] = 1'b0;
          blocked[blind_func]              = 1'b1;
          blind_state         = B_FIRST;
          blind_timer         = 0;
        end
      end
      B_FIRST: begin
        if (blind_timer == 40) begin
          src.new_read(blind_func + 1);
          blind_items[0] = src.current;
          blind_state    = B_SECOND;
          blind_timer    = 0;
        end
      end
      B_SECOND: begin
        if (!src.presenting) begin
          src.new_read(blind_func);
          blind_items[1] = src.current;
          blind_state    = B_GAP;
          blind_timer    = 0;
        end else begin
          check(blind_timer < 100, "first read of the round never taken");
        end
      end
      B_GAP: begin
        if (!src.presenting && blind_timer >= 20) begin
          check(blind_items[1].take_edge == blind_items[0].take_edge + 1, $sformatf(
                "blocked read taken %0d cycles after the open one, not back to back",
                blind_items[1].take_edge - blind_items[0].take_edge));
          src.new_read(blind_func + 2);
          blind_items[2] = src.current;
          blind_state    = B_THIRD;
          blind_timer    = 0;
        end else if (src.presenting) begin
          check(blind_timer < 100, "blocked read never taken");
        end
      end
      default: begin
        if (blind_items[2].sent) begin
          check(blind_items[1].dropped && !blind_items[1].sent, $sformatf(
                "blocked read tag %0d: dropped %0d, sent %0d", blind_items[1].tag,
                blind_items[1].dropped, blind_items[1].sent));
          check(blind_items[0].sent, "open read of the round not sent");
          func_ctrl.bus_master[blind_func] = 1'b1;
          blocked[blind_func]              = 1'b0;
          blind_rounds++;
          blind_state = B_SETTLE;
          blind_timer = 0;
        end else if (blind_timer == 200) begin
          check(1'b0, $sformatf(
                "read tag %0d not sent with one non-posted credit left after the drop",
                blind_items[2].tag));
          func_ctrl.bus_master[blind_func] = 1'b1;
          blocked[blind_func]              = 1'b0;
          blind_rounds = BLIND_ROUNDS;
          blind_state  = B_SETTLE;
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    if (!$value$plusargs("CYCLES=%d", stimulus_cycles)) stimulus_cycles = 20000;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("DATA_GAP_PCT=%d", data_gap_pct)) data_gap_pct = 20;
    if (!$value$plusargs("INFINITE=%d", infinite_mask)) infinite_mask = 0;
    if (!$value$plusargs("MIN_ACCEPT_PCT=%d", min_accept_pct)) min_accept_pct = 0;
    if (!$value$plusargs("MIN_BEAT_PCT=%d", min_beat_pct)) min_beat_pct = 0;
    if (!$value$plusargs("SOURCES=%d", source_mask)) source_mask = 8'hff;
    if (!$value$plusargs("W_RD=%d", weight_rd)) weight_rd = 30;
    if (!$value$plusargs("W_WR=%d", weight_wr)) weight_wr = 30;
    if (!$value$plusargs("W_CPL=%d", weight_cpl)) weight_cpl = 10;
    if (!$value$plusargs("W_CPLD=%d", weight_cpld)) weight_cpld = 20;
    if (!$value$plusargs("W_MSG=%d", weight_msg)) weight_msg = 10;
    if (!$value$plusargs("MAX_WRITE=%d", max_write_bytes)) max_write_bytes = MPS_BYTES_MAX;
    if (!$value$plusargs("MAX_READ=%d", max_read_bytes)) max_read_bytes = PAGE_BYTES;
    starve_enable      = $test$plusargs("STARVE");
    quiesce_enable     = $test$plusargs("QUIESCE");
    link_bounce_enable = $test$plusargs("LINK_BOUNCE");
    bounce_busy_enable = $test$plusargs("BOUNCE_BUSY");
    throughput_mode    = $test$plusargs("THROUGHPUT");
    ido_requested      = $test$plusargs("IDO");
    flicker_enable     = $test$plusargs("FLICKER");
    bus_master_churn   = $test$plusargs("BUS_MASTER_CHURN");
    blind_blocked      = $test$plusargs("BLIND_BLOCKED");
    if (!$value$plusargs("FROZEN=%d", frozen_mode)) frozen_mode = 0;

    partner            = new();
    decoder            = new();
    for (int s = 0; s < NUM_EGRESS_SRC; s++) sources[s] = new(s);
    errors         = 0;
    checks         = 0;
    blocked        = '0;
    q_state        = Q_IDLE;
    bounce_state   = 0;
    presented_last = '0;
    foreach (inflight[f]) inflight[f] = 0;

    func_ctrl        = '0;
    func_ctrl.bus    = 8'($urandom_range(1, 255));
    func_ctrl.enable = '1;
    func_ctrl.bus_master = '1;
    frozen_state     = F_FIND;
    blind_state      = B_SETTLE;
    sop_read         = null;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      req_valid[s]  = 1'b0;
      data_valid[s] = 1'b0;
      req[s]        = '0;
      data[s]       = '0;
    end
    pcie_tx_ready = 1'b0;
    link_state    = 1'b0;
    link_up_last  = 1'b0;
    pcie_link_up  = 1'b0;
    credit_limit  = '0;

    // Reset, then the link comes up some cycles later
    rst_n         = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    partner.link_start(infinite_mask);
    if (blind_blocked) partner.hdr_cap[CLASS_NP] = 2;
    for (int i = 0; i < 30; i++) begin
      drive(1'b1);
      @(posedge clk);
      sample ();
      @(negedge clk);
    end
    link_state = 1'b1;

    // Non-posted credits that the host never returns
    if (frozen_mode != 0 || flicker_enable) begin
      partner.starved[CLASS_NP] = 1'b1;
    end

    for (cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      bit stimulus_on;
      stimulus_on = (cycle < stimulus_cycles);
      if (quiesce_enable && stimulus_on) quiesce_step();
      if (frozen_mode != 0 && (stimulus_on || frozen_state != F_FIND)) frozen_step();
      if (flicker_enable && stimulus_on) flicker_step();
      if (flicker_enable && !stimulus_on) begin
        func_ctrl.quiesce_req = '0;
        blocked               = '0;
      end
      if (blind_blocked && blind_rounds < BLIND_ROUNDS &&
          (stimulus_on || blind_state != B_SETTLE)) begin
        blind_step();
      end
      // Bus Master Enable of about a quarter of the functions clear, drawn
      // again now and then, so that many sources hold blocked reads at once
      if (bus_master_churn) begin
        if (!stimulus_on) begin
          func_ctrl.bus_master = '1;
        end else if ($urandom_range(0, 199) == 0) begin
          for (int f = 0; f < NUM_FUNC; f++) func_ctrl.bus_master[f] = ($urandom_range(0, 3) != 0);
        end
      end
      if (link_bounce_enable && stimulus_on) bounce_step();
      if (!stimulus_on) begin
        // Drain, with every class getting its credits back
        for (int c = 0; c < NUM_CLASS; c++) partner.starved[c] = 1'b0;
        if (q_state != Q_IDLE) quiesce_step();
        if (frozen_mode != 0 && frozen_state != F_FIND) partner.starved[CLASS_NP] = 1'b1;
        if (blind_blocked && blind_state != B_SETTLE) partner.starved[CLASS_NP] = 1'b1;
        if (!link_state && expected.size() == 0 && taken_reads.size() == 0) begin
          partner.link_start(infinite_mask);
          link_state = 1'b1;
        end
        sources_paused = 1'b0;
      end
      drive(stimulus_on);
      @(posedge clk);
      sample ();
      @(negedge clk);
      if (cycle == stimulus_cycles / 4) begin
        window_cycles  = 0;
        window_accepts = 0;
        window_beats   = 0;
      end
      window_cycles++;
      if (cycle == stimulus_cycles * 3 / 4) begin
        $display("window: %0d cycles, %0d acceptances, %0d beats", window_cycles, window_accepts,
                 window_beats);
        check(window_accepts * 100 >= min_accept_pct * window_cycles, $sformatf(
              "acceptance rate %0d/%0d below %0d%%", window_accepts, window_cycles, min_accept_pct
              ));
        check(window_beats * 100 >= min_beat_pct * window_cycles, $sformatf(
              "beat rate %0d/%0d below %0d%%", window_beats, window_cycles, min_beat_pct));
      end
      if (!stimulus_on && expected.size() == 0 && q_state == Q_IDLE &&
          frozen_state == F_FIND && (!blind_blocked || blind_state == B_SETTLE)) begin
        bit idle;
        idle = 1'b1;
        for (int s = 0; s < NUM_EGRESS_SRC; s++) idle &= !sources[s].presenting;
        if (idle) break;
      end
    end

    // Notices of the last reads
    repeat (3) begin
      drive(1'b0);
      @(posedge clk);
      sample ();
      @(negedge clk);
    end

    check(cycle < WATCHDOG_CYCLES, "watchdog: the stream did not drain");
    foreach (all_reads[i]) begin
      check(all_reads[i].sent != all_reads[i].dropped, $sformatf(
            "read tag %0d: sent notice %0d, drop notice %0d", all_reads[i].tag, all_reads[i].sent,
            all_reads[i].dropped));
    end
    if (frozen_mode != 0) begin
      check(frozen_rounds >= 3, $sformatf("%0d withdrawal rounds", frozen_rounds));
    end
    if (blind_blocked) begin
      check(blind_rounds >= BLIND_ROUNDS, $sformatf("%0d blind rounds", blind_rounds));
    end
    if (flicker_enable || bus_master_churn) begin
      check(reads_dropped > 0 && reads_sent > 0, "no read withdrawn or none sent");
    end
    check(expected.size() == 0, $sformatf("%0d accepted TLPs never left", expected.size()));
    check(accepted_total > 0 && decoded_total == accepted_total,
          "accepted and decoded counts differ");
    if (starve_enable) check(posted_while_blocked > 0, "no posted TLP passed a blocked class");
    if (quiesce_enable) check(quiesce_rounds > 0, "no quiesce round completed");
    if (link_bounce_enable) check(link_bounces > 0, "no link bounce happened");
    if (ido_requested) check(ido_completions > 100, "too few completions with ID-based ordering");

    $display("accepted %0d (rd %0d, wr %0d, cpl %0d, cpld %0d, msg %0d), beats %0d",
             accepted_total, kind_count[0], kind_count[1], kind_count[2], kind_count[3],
             kind_count[4], beats_total);
    $display(
      "offsets %0d, 64-bit addresses %0d, posted past blocked %0d, quiesce rounds %0d, link bounces %0d",
      offsets_seen, wide_seen, posted_while_blocked, quiesce_rounds, link_bounces);
    $display("completions of requests with ID-based ordering %0d", ido_completions);
    $display("requests taken in the cycle of a link fall %0d", fall_takes);
    $display("reads taken %0d, sent %0d, withdrawn %0d, withdrawal rounds %0d", all_reads.size(),
             reads_sent, reads_dropped, frozen_rounds);
    $display("longest wait of a blocked read %0d cycles", longest_blocked_wait);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
