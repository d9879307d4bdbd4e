// =============================================================================
// hep_pcie_bfm.svh : root complex, link credits and TX monitor
// =============================================================================

typedef virtual hep_tb_if hep_vif_t;

// =============================================================================
// Root complex: sends TLPs on the RX stream and matches completions
// =============================================================================

class hep_rc_driver;

  hep_vif_t          vif;
  hep_tlp            send_queue[$];
  hep_tlp            current;
  byte unsigned      current_bytes[$];
  int                current_beat;
  int                np_credits = NP_REQ_MAX;
  int                np_outstanding = 0;
  bit [15:0]         requester_id = 16'h0000;
  int                next_tag = 0;
  mailbox #(hep_tlp) waiting[int];
  longint unsigned   sent = 0;
  longint unsigned   np_stalls = 0;
  longint unsigned   last_accept_cycle = 0;
  longint unsigned   completion_done[int];
  longint unsigned   completions_sent[int];

  // Non-posted requests by tag, for the attributes of their completions
  hep_tlp            requests[int];

  // PF BAR0 and CPL_TIMEOUT as the host has written them
  bit [31:0]         pf_bar_low;
  bit [31:0]         pf_bar_high;
  int                cpl_timeout = CPL_TIMEOUT_DEFAULT;
  longint unsigned   timeout_written_at[$];
  int                timeout_written[$];

  function new(hep_vif_t vif);
    this.vif = vif;
  endfunction

  function void on_reset();
    send_queue.delete();
    current = null;
    np_credits = NP_REQ_MAX;
    np_outstanding = 0;
    waiting.delete();
    requests.delete();
    cpl_timeout = CPL_TIMEOUT_DEFAULT;
  endfunction

  function void send(hep_tlp tlp);
    if (tlp.tlp_class() == TLP_CLASS_NON_POSTED) requests[tlp.tag] = tlp;
    observe_setting(tlp);
    send_queue.push_back(tlp);
  endfunction

  function void observe_setting(hep_tlp tlp);
    bit [63:0] bar = {pf_bar_high, pf_bar_low[31:4], 4'h0} & ~64'hF_FFFF;
    if (tlp.fmt_type == FT_CFGWR0 && tlp.completer_id[7:0] == 0 && tlp.first_be == 4'hF) begin
      bit [31:0] value = {tlp.data[3], tlp.data[2], tlp.data[1], tlp.data[0]};
      if (tlp.register_number == 10'h004) pf_bar_low = value;
      if (tlp.register_number == 10'h005) pf_bar_high = value;
    end
    if (tlp.is_mem_write() && tlp.address == bar + 64'h9_0000 && tlp.first_be == 4'hF &&
        tlp.data.size() >= 4)
    begin
      cpl_timeout = int'({tlp.data[3], tlp.data[2], tlp.data[1], tlp.data[0]});
      timeout_written_at.push_back(vif.cycle);
      timeout_written.push_back(cpl_timeout);
    end
  endfunction

  // The smallest CPL_TIMEOUT in force from cycle since on, where a reset
  // value counts as well
  function int lowest_timeout(longint unsigned since);
    int lowest = CPL_TIMEOUT_DEFAULT;
    int in_force = CPL_TIMEOUT_DEFAULT;
    foreach (timeout_written[i]) begin
      if (timeout_written_at[i] <= since) in_force = timeout_written[i];
      else if (timeout_written[i] < lowest) lowest = timeout_written[i];
    end
    return (in_force < lowest) ? in_force : lowest;
  endfunction

  function int queued_completions();
    int count = 0;
    foreach (send_queue[i]) if (send_queue[i].is_completion()) count++;
    return count;
  endfunction

  // Posted requests and completions pass non-posted requests stalled on credit
  function hep_tlp pick();
    foreach (send_queue[i]) begin
      hep_tlp tlp = send_queue[i];
      if (tlp.tlp_class() != TLP_CLASS_NON_POSTED || np_credits > 0) begin
        send_queue.delete(i);
        if (tlp.tlp_class() == TLP_CLASS_NON_POSTED) begin
          np_credits--;
          np_outstanding++;
        end
        return tlp;
      end
    end
    if (send_queue.size() > 0) np_stalls++;
    return null;
  endfunction

  function int allocate_tag();
    for (int i = 0; i < 256; i++) begin
      int tag = (next_tag + i) % 256;
      if (!waiting.exists(tag)) begin
        next_tag = (tag + 1) % 256;
        waiting[tag] = new();
        return tag;
      end
    end
    return -1;
  endfunction

  function void complete(hep_tlp tlp);
    if (!waiting.exists(tlp.tag)) begin
      hep_check::fail($sformatf("completion with no request: %s", tlp.describe()));
      return;
    end
    void'(waiting[tlp.tag].try_put(tlp));
  endfunction

  // Waits for the completion of tag, null after timeout cycles
  task wait_completion(int tag, int timeout, output hep_tlp tlp);
    tlp = null;
    repeat (timeout) begin
      @(negedge vif.clk);
      if (!waiting.exists(tag)) return;
      if (waiting[tag].try_get(tlp)) begin
        waiting.delete(tag);
        return;
      end
    end
    waiting.delete(tag);
  endtask

  function void drive_idle();
    vif.pcie_rx_valid  = 0;
    vif.pcie_rx_sop    = 0;
    vif.pcie_rx_eop    = 0;
    vif.pcie_rx_eop_dw = 0;
    vif.pcie_rx_data   = '0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge vif.clk);

      // Credit returns from the block
      if (vif.rst_n && vif.pcie_np_credit_return === 1'b1) begin
        np_credits++;
        np_outstanding--;
        hep_check::ok(np_credits <= NP_REQ_MAX && np_outstanding >= 0,
                      "pcie_np_credit_return beyond the requests outstanding");
      end

      if (current == null) begin
        current = pick();
        if (current != null) begin
          current.encode(current_bytes);
          current_beat = 0;
          current.cycle = vif.cycle;
        end
      end
      if (current == null) begin
        drive_idle();
        continue;
      end

      begin
        int dwords = current_bytes.size() / 4;
        int beats = (dwords + BEAT_DW - 1) / BEAT_DW;
        logic [DATA_W-1:0] data = '0;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          int index = current_beat * BEAT_BYTES + i;
          if (index < current_bytes.size()) data[8*i +: 8] = current_bytes[index];
        end
        vif.pcie_rx_data   = data;
        vif.pcie_rx_sop    = current_beat == 0;
        vif.pcie_rx_eop    = current_beat == beats - 1;
        vif.pcie_rx_eop_dw = (current_beat == beats - 1) ? DW_INDEX_W'((dwords - 1) % BEAT_DW) : '1;
        vif.pcie_rx_valid  = 1;
        if (vif.pcie_rx_ready === 1'b1) begin
          last_accept_cycle = vif.cycle;
          current_beat++;
          if (current_beat == beats) begin
            current.arrival = vif.cycle;
            if (current.is_completion()) begin
              int f = current.requester_id[7:0];
              completion_done[f] = vif.cycle;
              completions_sent[f] = completions_sent.exists(f) ? completions_sent[f] + 1 : 1;
            end
            current = null;
            sent++;
          end
        end
      end
    end
  endtask

endclass

// =============================================================================
// Credit limits of the link partner
// =============================================================================

typedef enum int {
  CREDIT_PH,
  CREDIT_PD,
  CREDIT_NPH,
  CREDIT_NPD,
  CREDIT_CPLH,
  CREDIT_CPLD
} credit_kind_e;

class hep_link_credits;

  hep_vif_t        vif;

  // Receive buffer of the partner per kind, in credits
  int              capacity[6] = '{32, 256, 16, 16, 32, 256};
  bit              infinite[6] = '{0, 0, 0, 0, 1, 1};
  int              return_delay_min = 8;
  int              return_delay_max = 64;

  // Cumulative counts, wrapped to the field width when driven
  longint unsigned limit[6];
  longint unsigned consumed[6];
  bit              starved[6];
  longint unsigned stall_cycles[6];
  longint unsigned release_at[$];
  int              release_kind[$];
  int              release_count[$];

  function new(hep_vif_t vif);
    this.vif = vif;
    on_reset();
  endfunction

  static function int width(int kind);
    return (kind % 2 == 0) ? HDR_CREDIT_W : DATA_CREDIT_W;
  endfunction

  function void on_reset();
    foreach (limit[k]) begin
      limit[k] = capacity[k];
      consumed[k] = 0;
      starved[k] = 0;
    end
    release_at.delete();
    release_kind.delete();
    release_count.delete();
  endfunction

  function void drive();
    vif.pcie_tx_ph_limit   = limit[CREDIT_PH][HDR_CREDIT_W-1:0];
    vif.pcie_tx_pd_limit   = limit[CREDIT_PD][DATA_CREDIT_W-1:0];
    vif.pcie_tx_nph_limit  = limit[CREDIT_NPH][HDR_CREDIT_W-1:0];
    vif.pcie_tx_npd_limit  = limit[CREDIT_NPD][DATA_CREDIT_W-1:0];
    vif.pcie_tx_cplh_limit = limit[CREDIT_CPLH][HDR_CREDIT_W-1:0];
    vif.pcie_tx_cpld_limit = limit[CREDIT_CPLD][DATA_CREDIT_W-1:0];
    for (int k = 0; k < 6; k++) vif.pcie_tx_credit_infinite[k] = infinite[k];
  endfunction

  // Checks a TLP against the limits and consumes its credits
  function void consume(hep_tlp tlp);
    int header_kind;
    int data_kind;
    case (tlp.tlp_class())
      TLP_CLASS_POSTED:     header_kind = CREDIT_PH;
      TLP_CLASS_NON_POSTED: header_kind = CREDIT_NPH;
      default:              header_kind = CREDIT_CPLH;
    endcase
    data_kind = header_kind + 1;
    take(header_kind, 1, tlp);
    if (tlp.has_data()) take(data_kind, tlp.data_credits(), tlp);
  endfunction

  function void take(int kind, int count, hep_tlp tlp);
    consumed[kind] += count;
    if (!infinite[kind])
      hep_check::ok(consumed[kind] <= limit[kind],
                    $sformatf("credit limit %0d exceeded by %s (consumed %0d, limit %0d)",
                              kind, tlp.describe(), consumed[kind], limit[kind]));
    release_at.push_back(vif.cycle + return_delay_min +
                         $urandom_range(return_delay_max - return_delay_min));
    release_kind.push_back(kind);
    release_count.push_back(count);
  endfunction

  function void starve(int kind, bit on);
    starved[kind] = on;
  endfunction

  // Frees credits after the partner has drained the TLPs
  task run();
    drive();
    forever begin
      @(negedge vif.clk);
      for (int k = 0; k < 6; k++) if (starved[k]) stall_cycles[k]++;
      for (int i = 0; i < release_at.size(); i++) begin
        if (release_at[i] <= vif.cycle && !starved[release_kind[i]]) begin
          limit[release_kind[i]] += release_count[i];
          release_at.delete(i);
          release_kind.delete(i);
          release_count.delete(i);
          i--;
        end
      end
      drive();
    end
  endtask

endclass

// =============================================================================
// TX monitor: backpressure, stream rules, request checks and dispatch
// =============================================================================

class hep_tx_monitor;

  hep_vif_t          vif;
  hep_rc_driver      rc;
  hep_link_credits   credits;
  hep_host_mem       host;
  mailbox #(hep_tlp) reads = new();
  hep_tlp            read_log[$];
  hep_tlp            messages[$];

  int                ready_percent = 100;
  bit [7:0]          bus = 0;
  int                mps_bytes = MPS_BYTES_MAX;
  int                mrrs_bytes = MRRS_BYTES_MAX;
  longint unsigned   link_order = 0;
  longint unsigned   counts[3];
  bit                tag_busy[256];
  longint unsigned   read_bytes_total = 0;
  longint unsigned   write_bytes_total = 0;
  longint unsigned   silent_from[int];
  longint unsigned   last_request[int];

  // Host view of each tag: the read that holds it, and for a read the host
  // never answers the end of its quarantine
  hep_tlp            tag_read[256];
  longint unsigned   tag_lost_at[256];
  bit                tag_lost[256];

  // Reads that the block has reported ended, by function and byte range
  int                ended_func[$];
  bit [63:0]         ended_start[$];
  bit [63:0]         ended_stop[$];
  longint unsigned   ended_from[$];
  string             ended_what[$];

  byte unsigned      bytes[$];
  bit                in_tlp;

  function new(hep_vif_t vif, hep_rc_driver rc, hep_link_credits credits, hep_host_mem host);
    this.vif = vif;
    this.rc = rc;
    this.credits = credits;
    this.host = host;
  endfunction

  function void on_reset();
    in_tlp = 0;
    bytes.delete();
    foreach (tag_busy[i]) begin
      tag_busy[i] = 0;
      tag_lost[i] = 0;
    end
  endfunction

  // Called by the host when the last completion of a tag leaves
  function void release_tag(int tag);
    tag_busy[tag] = 0;
    tag_lost[tag] = 0;
  endfunction

  // Called by the host when it decides never to answer a read. The tag
  // stays busy until twice CPL_TIMEOUT after the read left, the earliest
  // end of its quarantine.
  function void lose_tag(int tag);
    tag_lost[tag] = 1;
    tag_lost_at[tag] = (tag_read[tag] != null) ? tag_read[tag].cycle : vif.cycle;
  endfunction

  // CPL_TIMEOUT can change while the tag waits, and a PF FLR or hot reset
  // returns it to its reset value, which the root complex does not follow,
  // so the smallest value in force since the read left is taken
  function bit tag_outstanding(int tag);
    longint unsigned timeout;
    if (!tag_busy[tag]) return 0;
    timeout = rc.lowest_timeout(tag_lost_at[tag]);
    if (tag_lost[tag] && vif.cycle >= tag_lost_at[tag] + 2 * timeout) begin
      release_tag(tag);
      return 0;
    end
    return 1;
  endfunction

  // ===========================================================================
  // Reads that must not leave
  // ===========================================================================

  // No read of function f into [start, start + bytes) may leave after
  // from_cycle, the cycle in which the block reported it ended. Reads
  // already logged are checked too.
  function void forbid_reads(int f, bit [63:0] start, longint unsigned bytes,
                             longint unsigned from_cycle, string what);
    ended_func.push_back(f);
    ended_start.push_back(start);
    ended_stop.push_back(start + bytes);
    ended_from.push_back(from_cycle);
    ended_what.push_back(what);
    foreach (read_log[i]) check_ended(read_log[i], ended_func.size() - 1);
  endfunction

  // Software owns the range again, as when a buffer is posted anew
  function void allow_reads(int f, bit [63:0] start, longint unsigned bytes);
    for (int i = ended_func.size() - 1; i >= 0; i--)
      if (ended_func[i] == f && ended_start[i] < start + bytes && start < ended_stop[i]) begin
        ended_func.delete(i);
        ended_start.delete(i);
        ended_stop.delete(i);
        ended_from.delete(i);
        ended_what.delete(i);
      end
  endfunction

  function void check_ended(hep_tlp tlp, int index);
    bit [63:0] start = tlp.first_byte();
    bit [63:0] stop = start + tlp.request_bytes();
    if (tlp.requester_id[7:0] != ended_func[index] || tlp.cycle <= ended_from[index] ||
        !(start < ended_stop[index] && ended_start[index] < stop))
      return;
    hep_check::fail($sformatf("%s left at cycle %0d, %0d cycles after %s", tlp.describe(),
                              tlp.cycle, tlp.cycle - ended_from[index], ended_what[index]));
  endfunction

  task run();
    vif.pcie_tx_ready = 0;
    forever begin
      logic valid;
      logic ready;
      @(negedge vif.clk);
      valid = vif.pcie_tx_valid;
      ready = ($urandom_range(99) < ready_percent);
      vif.pcie_tx_ready = ready;
      if (vif.rst_n !== 1'b1) begin
        on_reset();
        continue;
      end
      if (in_tlp) hep_check::ok(valid === 1'b1, "pcie_tx_valid low in_tlp a TLP");
      if (valid === 1'b1 && ready) beat();
    end
  endtask

  function void beat();
    int last_dw = vif.pcie_tx_eop ? int'(vif.pcie_tx_eop_dw) : BEAT_DW - 1;
    if (vif.pcie_tx_sop) begin
      hep_check::ok(!in_tlp, "pcie_tx_sop in_tlp a TLP");
      bytes.delete();
      in_tlp = 1;
    end else if (!in_tlp) begin
      hep_check::fail("pcie_tx beat without a start");
      return;
    end
    for (int i = 0; i < 4 * (last_dw + 1); i++) bytes.push_back(vif.pcie_tx_data[8*i +: 8]);
    if (vif.pcie_tx_eop) begin
      in_tlp = 0;
      finish_tlp();
    end
  endfunction

  function void finish_tlp();
    hep_tlp tlp = new();
    if (!hep_check::ok(tlp.decode(bytes), "pcie_tx TLP shorter than its header")) return;
    tlp.link_order = link_order++;
    tlp.cycle = vif.cycle;
    hep_check::ok(tlp.data.size() == 4 * tlp.payload_dw(),
                  $sformatf("pcie_tx %s carries %0d bytes for Length %0d", tlp.name(),
                            tlp.data.size(), tlp.length));
    hep_check::ok(!tlp.td && !tlp.ep, $sformatf("pcie_tx %s sets TD or EP", tlp.describe()));
    if (tlp.is_completion()) check_completion_attributes(tlp);
    else
      hep_check::ok(tlp.tc == 0 && tlp.attr == 0,
                    $sformatf("pcie_tx %s sets TC or attributes", tlp.describe()));
    credits.consume(tlp);
    counts[tlp.tlp_class()]++;

    if (tlp.is_mem_read() || tlp.is_mem_write()) begin
      int f = tlp.requester_id[7:0];
      check_request(tlp);
      last_request[f] = tlp.cycle;
      if (silent_from.exists(f))
        hep_check::ok(tlp.cycle < silent_from[f],
                      $sformatf("%s of function %0d after its quiesce bound, cycle %0d",
                                tlp.describe(), f, silent_from[f]));
    end
    if (tlp.is_mem_write()) begin
      byte unsigned payload[$];
      bit [63:0] start = tlp.first_byte();
      int count = tlp.request_bytes();
      int offset = int'(start - tlp.address);
      for (int i = 0; i < count; i++) payload.push_back(tlp.data[offset + i]);
      write_bytes_total += count;
      host.record_write(tlp.link_order, tlp.cycle, start, tlp.requester_id, payload);
    end else if (tlp.is_mem_read()) begin
      hep_check::ok(tlp.tag < NUM_TAGS, $sformatf("read tag %0d out of range", tlp.tag));
      if (tag_outstanding(tlp.tag))
        hep_check::fail($sformatf("%s reuses the tag of %s, which left at cycle %0d and is %s",
                                  tlp.describe(), tag_read[tlp.tag].describe(),
                                  tag_read[tlp.tag].cycle,
                                  tag_lost[tlp.tag] ? "not answered and within twice CPL_TIMEOUT"
                                                    : "not yet answered by the host"));
      tag_busy[tlp.tag] = 1;
      tag_lost[tlp.tag] = 0;
      tag_read[tlp.tag] = tlp;
      foreach (ended_func[i]) check_ended(tlp, i);
      read_bytes_total += tlp.request_bytes();
      read_log.push_back(tlp);
      void'(reads.try_put(tlp));
    end else if (tlp.is_completion()) begin
      rc.complete(tlp);
    end else if (tlp.is_message()) begin
      messages.push_back(tlp);
    end else begin
      hep_check::fail($sformatf("pcie_tx unexpected TLP %s", tlp.describe()));
    end
  endfunction

  // TC, relaxed ordering and no-snoop come from the request, and ID-based
  // ordering is clear because IDO Completion Enable is not implemented
  function void check_completion_attributes(hep_tlp tlp);
    hep_tlp request = rc.requests.exists(tlp.tag) ? rc.requests[tlp.tag] : null;
    bit [2:0] tc = (request != null) ? request.tc : 3'd0;
    bit [2:0] attr = (request != null) ? {1'b0, request.attr[1:0]} : 3'd0;
    hep_check::ok(tlp.tc == tc && tlp.attr == attr,
                  $sformatf("pcie_tx %s with TC %0d attributes %03b, expected TC %0d attributes %03b",
                            tlp.describe(), tlp.tc, tlp.attr, tc, attr));
  endfunction

  function void check_request(hep_tlp tlp);
    bit [63:0] start = tlp.first_byte();
    int count = tlp.request_bytes();
    bit [63:0] last = start + count - 1;
    hep_check::ok(tlp.four_dw() == (tlp.address >= 64'h1_0000_0000),
                  $sformatf("%s header size does not match the address", tlp.describe()));
    hep_check::ok(tlp.requester_id[15:8] == bus && tlp.requester_id[7:0] <= NUM_VF,
                  $sformatf("%s requester ID not bus %0h with a function index", tlp.describe(),
                            bus));
    hep_check::ok(start[63:12] == last[63:12],
                  $sformatf("%s crosses a 4 KB boundary", tlp.describe()));
    if (tlp.is_mem_write())
      hep_check::ok(count <= mps_bytes,
                    $sformatf("%s longer than %0d bytes", tlp.describe(), mps_bytes));
    else
      hep_check::ok(count <= mrrs_bytes,
                    $sformatf("%s longer than %0d bytes", tlp.describe(), mrrs_bytes));
  endfunction

endclass

// =============================================================================
// Host completer: serves the block's reads with latency, splits and reorder
// =============================================================================

class hep_host_read;
  hep_tlp          request;
  longint unsigned due;
  hep_tlp          parts[$];
  bit              built;
  bit              answered;
endclass

class hep_host_responder;

  hep_vif_t          vif;
  hep_rc_driver      rc;
  hep_tx_monitor     monitor;
  hep_host_mem       host;

  int                latency = 450;
  int                jitter = 40;
  int                split_percent = 50;
  int                max_payload = 256;
  bit [15:0]         completer_id = 16'h0000;
  hep_host_read      pending[int];
  longint unsigned   split_count = 0;
  longint unsigned   completion_count = 0;
  longint unsigned   reads_by_parts[int];
  longint unsigned   reorder_count = 0;
  longint unsigned   injected_count[4];
  int                last_tag = -1;

  // Bytes of reads received and not yet completed, as the host sees them
  longint unsigned   outstanding_bytes = 0;
  longint unsigned   peak_outstanding_bytes = 0;

  // Reads matching a hold stay pending until the hold is released
  bit                hold_all = 0;
  bit                hold_function[int];
  bit [63:0]         hold_start[$];
  bit [63:0]         hold_stop[$];

  // Latency of reads that start in a slow 4 KB page, by page number
  int                slow_page[bit [51:0]];

  // Cycle at which the last read without completion was due
  longint unsigned   last_lost_cycle = 0;

  function new(hep_vif_t vif, hep_rc_driver rc, hep_tx_monitor monitor, hep_host_mem host);
    this.vif = vif;
    this.rc = rc;
    this.monitor = monitor;
    this.host = host;
  endfunction

  function void on_reset();
    pending.delete();
    outstanding_bytes = 0;
  endfunction

  function bit held(hep_tlp request);
    bit [63:0] start = request.first_byte();
    bit [63:0] stop = start + request.request_bytes();
    if (hold_all || hold_function.exists(request.requester_id[7:0])) return 1;
    foreach (hold_start[i]) if (start < hold_stop[i] && hold_start[i] < stop) return 1;
    return 0;
  endfunction

  function void hold_range(bit [63:0] start, longint unsigned bytes);
    hold_start.push_back(start);
    hold_stop.push_back(start + bytes);
  endfunction

  function void slow_range(bit [63:0] start, longint unsigned bytes, int cycles);
    for (bit [63:0] page = start >> 12; page <= (start + bytes - 1) >> 12; page++)
      slow_page[page[51:0]] = cycles;
  endfunction

  function void clear_slow();
    slow_page.delete();
  endfunction

  function int read_latency(hep_tlp request);
    bit [63:0] page = request.first_byte() >> 12;
    return slow_page.exists(page[51:0]) ? slow_page[page[51:0]] : latency;
  endfunction

  function void release_holds();
    hold_all = 0;
    hold_function.delete();
    hold_start.delete();
    hold_stop.delete();
  endfunction

  // Reads of function f not yet completed, held or not
  function int pending_for(int f);
    int count = 0;
    foreach (pending[tag]) if (pending[tag].request.requester_id[7:0] == f) count++;
    return count;
  endfunction

  function int held_count();
    int count = 0;
    foreach (pending[tag]) if (held(pending[tag].request)) count++;
    return count;
  endfunction

  // Builds the completions of a read from host memory as it is when they leave
  function void build(hep_host_read read);
    hep_tlp request = read.request;
    bit [63:0] address = request.first_byte();
    int remaining = request.request_bytes();
    inject_kind_e kind;
    bit poisoned = 0;
    read.built = 1;
    if (host.injected(address, remaining, kind)) begin
      injected_count[kind]++;
      case (kind)
        INJECT_NO_COMPLETION: begin
          last_lost_cycle = vif.cycle;
          return;
        end
        INJECT_UR, INJECT_CA: begin
          byte unsigned none[$];
          read.parts.push_back(hep_tlp::completion(completer_id, request.requester_id,
              request.tag, (kind == INJECT_UR) ? 3'b001 : 3'b100, remaining[11:0], 7'h0, none));
          return;
        end
        default: poisoned = 1;
      endcase
    end
    while (remaining > 0) begin
      bit [63:0] stop = (address | 64'h3F) + 1;
      bit [63:0] aligned = address & ~64'h3;
      byte unsigned dwords[$];
      hep_tlp part;
      while (stop < address + remaining && $urandom_range(99) >= split_percent &&
             stop + 64 - aligned <= max_payload)
        stop += 64;
      if (stop > address + remaining) stop = address + remaining;
      for (bit [63:0] a = aligned; a < ((stop + 3) & ~64'h3); a++) dwords.push_back(host.read8(a));
      part = hep_tlp::completion(completer_id, request.requester_id, request.tag, 3'b000,
                                 remaining[11:0], address[6:0], dwords);
      part.ep = poisoned;
      read.parts.push_back(part);
      remaining -= int'(stop - address);
      address = stop;
    end
    if (read.parts.size() > 1) split_count++;
    reads_by_parts[read.parts.size()]++;
  endfunction

  task run();
    forever begin
      hep_tlp request;
      int eligible[$];
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        on_reset();
        continue;
      end
      while (monitor.reads.try_get(request)) begin
        hep_host_read read = new();
        read.request = request;
        read.due = vif.cycle + read_latency(request) + $urandom_range(jitter);
        read.built = 0;
        pending[request.tag] = read;
        outstanding_bytes += request.request_bytes();
        if (outstanding_bytes > peak_outstanding_bytes) peak_outstanding_bytes = outstanding_bytes;
      end

      // One completion per cycle at most, from a random tag that is due
      if (rc.queued_completions() >= 2) continue;
      foreach (pending[tag])
        if (pending[tag].due <= vif.cycle && !held(pending[tag].request)) eligible.push_back(tag);
      if (eligible.size() == 0) continue;
      begin
        int tag = eligible[$urandom_range(eligible.size() - 1)];
        if (!pending[tag].built) build(pending[tag]);
        if (pending[tag].parts.size() > 0) begin
          pending[tag].answered = 1;
          if (last_tag >= 0 && tag != last_tag && pending.exists(last_tag)) reorder_count++;
          rc.send(pending[tag].parts.pop_front());
          completion_count++;
          last_tag = tag;
        end
        if (pending[tag].parts.size() == 0) begin
          bit answered = pending[tag].answered;
          outstanding_bytes -= pending[tag].request.request_bytes();
          pending.delete(tag);
          if (answered) monitor.release_tag(tag);
          else monitor.lose_tag(tag);
        end
      end
    end
  endtask

endclass
