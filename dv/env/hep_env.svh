// =============================================================================
// hep_env.svh : top-level environment and register helpers
// =============================================================================

class hep_env;

  hep_vif_t           vif;
  hep_host_mem        host;
  hep_rc_driver       rc;
  hep_link_credits    credits;
  hep_tx_monitor      monitor;
  hep_host_responder  responder;
  hep_mac_rx_driver   mac_rx[NUM_PORTS];
  hep_mac_tx_sink     mac_tx[NUM_PORTS];
  hep_ref_model       model;
  hep_scoreboard      board;

  bit [7:0]           bus = 8'h03;
  int                 completion_timeout = 4000;

  // When set, wait_quiet ends once every host frame is written back, no host
  // read is pending and nothing has been written or sent for this many
  // cycles, because the frames that the model delivers may have been dropped.
  // A read that gets no completion ends a frame only at its timeout, so the
  // wait also lasts lost_read_wait cycles from the last such read.
  int                 settle_quiet = 0;
  int                 lost_read_wait = 0;
  bit [63:0]          pf_bar = 64'h0000_0000_8000_0000;
  bit [63:0]          vf_bar = 64'h0000_0040_0000_0000;
  hep_page_table      tables[NUM_FUNC];

  function new(hep_vif_t vif, bit acl_enable, bit page_1g_enable);
    this.vif = vif;
    host = new();
    rc = new(vif);
    credits = new(vif);
    monitor = new(vif, rc, credits, host);
    responder = new(vif, rc, monitor, host);
    model = new(host);
    model.acl_enable = acl_enable;
    model.page_1g_enable = page_1g_enable;
    board = new(model, host);
    for (int p = 0; p < NUM_PORTS; p++) begin
      mac_rx[p] = new(vif, p);
      mac_tx[p] = new(vif, p);
      board.sinks[p] = mac_tx[p];
    end
  endfunction

  task start();
    vif.pcie_link_up = 0;
    vif.pcie_hot_reset = 0;
    fork
      rc.run();
      credits.run();
      monitor.run();
      responder.run();
      mac_rx[0].run();
      mac_rx[1].run();
      mac_tx[0].run();
      mac_tx[1].run();
    join_none
  endtask

  // ===========================================================================
  // Reset of the clock domain
  // ===========================================================================

  // Drops rst_n at a falling edge, holds it for cycles and releases it
  task reset(int cycles = 10);
    @(negedge vif.clk);
    vif.rst_n = 0;
    rc.on_reset();
    credits.on_reset();
    monitor.on_reset();
    responder.on_reset();
    model.reset_all();
    model.crs_clear();
    monitor.bus = 0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
    vif.pcie_link_up = 1;
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(negedge vif.clk);
  endtask

  // ===========================================================================
  // Configuration requests
  // ===========================================================================

  localparam bit [2:0] STATUS_CRS = 3'b010;

  // Arrival of the last configuration request of cfg_request
  longint             cfg_arrival;

  // Own generator of the repeat waits, so that a CRS leaves the seed's draws alone
  int unsigned        crs_draw = 1;

  function int crs_wait();
    crs_draw = crs_draw * 1103515245 + 12345;
    return 16 + int'((crs_draw >> 16) % 49);
  endfunction

  // Same request under a new tag
  function hep_tlp cfg_again(hep_tlp request, int tag);
    hep_tlp again = new();
    again.fmt_type = request.fmt_type;
    again.length = request.length;
    again.first_be = request.first_be;
    again.last_be = request.last_be;
    again.requester_id = request.requester_id;
    again.tag = 8'(tag);
    again.completer_id = request.completer_id;
    again.register_number = request.register_number;
    again.data = request.data;
    return again;
  endfunction

  // Waits for the completion of a configuration request already sent. A CRS
  // is accepted only in the function's reset window, and with retry set the
  // request is repeated after 16 to 64 cycles, as a root complex does, until
  // it completes otherwise or the reset outlasts the model's bound.
  task cfg_complete(hep_tlp request, int timeout, output hep_tlp completion,
                    input bit retry = 1);
    int f = request.completer_id[7:0];
    longint first_crs = -1;
    forever begin
      rc.wait_completion(request.tag, timeout, completion);
      cfg_arrival = request.arrival;
      if (completion == null) return;
      if (completion.status == 3'b000) begin
        hep_check::ok(!model.reset_certain(f, request.arrival),
                      $sformatf("SC for %s of function %0d arriving %0d cycles into its reset",
                                request.name(), f, request.arrival - model.crs_from[f]));
        model.served(f, request.arrival);
      end
      if (completion.status != STATUS_CRS) return;
      hep_check::ok(completion.fmt_type == FT_CPL, "CRS completion carries data");
      hep_check::ok(model.crs_allowed(f, request.arrival),
                    $sformatf("CRS for %s of function %0d arriving in cycle %0d, outside its reset",
                              request.name(), f, request.arrival));
      if (first_crs < 0) first_crs = request.arrival;
      if (!retry) return;
      if (!hep_check::ok(longint'(vif.cycle) - first_crs <= model.crs_bound,
                         $sformatf("function %0d still in reset %0d cycles after its first CRS",
                                   f, longint'(vif.cycle) - first_crs)))
        return;
      wait_cycles(crs_wait());
      request = cfg_again(request, rc.allocate_tag());
      rc.send(request);
    end
  endtask

  task cfg_request(bit write, int f, bit [11:0] offset, bit [31:0] value, bit [3:0] be,
                   output bit [31:0] data, output bit [2:0] status, input bit type1 = 0,
                   input bit retry = 1);
    hep_tlp request;
    hep_tlp completion;
    int tag = rc.allocate_tag();
    request = hep_tlp::config_request(write, type1, {bus, 8'(f)}, offset, value, be,
                                      rc.requester_id, 8'(tag));
    rc.send(request);
    cfg_complete(request, completion_timeout, completion, retry);
    data = 0;
    status = 3'b111;
    if (!hep_check::ok(completion != null,
                       $sformatf("no completion for %s of function %0d offset %03h",
                                 request.name(), f, offset)))
      return;
    status = completion.status;
    hep_check::equal(completion.requester_id, rc.requester_id, "completion requester ID");
    if (status == 3'b000) begin
      hep_check::equal(completion.completer_id, {bus, 8'(f)}, "configuration completer ID");
      if (!write) begin
        hep_check::ok(completion.fmt_type == FT_CPLD && completion.data.size() == 4,
                      "configuration read completion is a 1 DW CplD");
        for (int i = 0; i < 4 && i < completion.data.size(); i++)
          data[8*i +: 8] = completion.data[i];
      end else begin
        hep_check::ok(completion.fmt_type == FT_CPL, "configuration write completion is a Cpl");
      end
    end
  endtask

  task cfg_read(int f, bit [11:0] offset, output bit [31:0] data);
    bit [2:0] status;
    cfg_request(0, f, offset, 0, 4'hF, data, status);
    hep_check::equal(status, 0, $sformatf("CfgRd0 of function %0d offset %03h status", f, offset));
  endtask

  task cfg_write(int f, bit [11:0] offset, bit [31:0] value, bit [3:0] be = 4'hF);
    bit [31:0] data;
    bit [2:0] status;
    cfg_request(1, f, offset, value, be, data, status);
    if (hep_check::equal(status, 0, $sformatf("CfgWr0 of function %0d offset %03h status", f,
                                              offset))) begin
      model.config_write(f, offset, value, be, bus, cfg_arrival);
      monitor.bus = bus;
      monitor.mps_bytes = model.mps_bytes;
      monitor.mrrs_bytes = model.mrrs_bytes;
    end
  endtask

  task cfg_expect(int f, bit [11:0] offset, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    cfg_read(f, offset, data);
    hep_check::equal(data & mask, expected & mask,
                     $sformatf("function %0d config %03h %s", f, offset, what));
  endtask

  // ===========================================================================
  // Memory requests to the BARs
  // ===========================================================================

  function bit [63:0] bar_address(int f, bit [19:0] offset);
    return (f == 0) ? pf_bar + offset : vf_bar + 64'(f - 1) * 8192 + offset;
  endfunction

  function void mmio_write_raw(bit [63:0] address, byte unsigned bytes[$], bit poisoned = 0);
    hep_tlp request = hep_tlp::mem_write(address, bytes, rc.requester_id);
    request.ep = poisoned;
    rc.send(request);
  endfunction

  function void mmio_write(int f, bit [19:0] offset, bit [63:0] value);
    byte unsigned bytes[$];
    for (int i = 0; i < 8; i++) bytes.push_back(value[8*i +: 8]);
    mmio_write_raw(bar_address(f, offset), bytes);
    model.register_write(f, offset, value);
  endfunction

  function void mmio_write32(int f, bit [19:0] offset, bit [31:0] value);
    byte unsigned bytes[$];
    for (int i = 0; i < 4; i++) bytes.push_back(value[8*i +: 8]);
    mmio_write_raw(bar_address(f, offset), bytes);
  endfunction

  // Returns the completion status; data holds bytes of the requested span
  task mmio_read_raw(bit [63:0] address, int bytes, output bit [63:0] data,
                     output bit [2:0] status);
    hep_tlp completion;
    int tag = rc.allocate_tag();
    hep_tlp request = hep_tlp::mem_read(address, bytes, rc.requester_id, 8'(tag));
    rc.send(request);
    rc.wait_completion(tag, completion_timeout, completion);
    data = 0;
    status = 3'b111;
    if (!hep_check::ok(completion != null, $sformatf("no completion for %s", request.describe())))
      return;
    status = completion.status;
    if (status != 0) return;
    hep_check::ok(completion.byte_count == bytes && completion.lower_address == address[6:0],
                  $sformatf("MMIO completion byte count %0d lower address %02h",
                            completion.byte_count, completion.lower_address));
    for (int i = 0; i < bytes; i++) begin
      int index = int'(address[1:0]) + i;
      if (index < completion.data.size()) data[8*i +: 8] = completion.data[index];
    end
  endtask

  task mmio_read(int f, bit [19:0] offset, output bit [63:0] data);
    bit [2:0] status;
    mmio_read_raw(bar_address(f, offset), 8, data, status);
    hep_check::equal(status, 0, $sformatf("MMIO read of function %0d offset %05h status", f,
                                          offset));
  endtask

  // ===========================================================================
  // Enumeration
  // ===========================================================================

  task enumerate(int num_vfs);
    bit [31:0] data;
    cfg_write(0, 12'h004, 32'h0000_0000);
    cfg_write(0, 12'h010, pf_bar[31:0]);
    cfg_write(0, 12'h014, pf_bar[63:32]);
    cfg_write(0, 12'h004, 32'h0000_0106);
    cfg_write(0, 12'h048, 32'h0000_202F, 4'b0011);
    cfg_write(0, 12'h174, vf_bar[31:0]);
    cfg_write(0, 12'h178, vf_bar[63:32]);
    cfg_write(0, 12'h160, num_vfs, 4'b0011);
    cfg_write(0, 12'h158, 32'h0000_0019, 4'b0001);
  endtask

  task enable_function(int f);
    cfg_write(f, 12'h004, (f == 0) ? 32'h0000_0106 : 32'h0000_0004);
  endtask

  // Initiate Function Level Reset in the VF's Device Control
  task vf_flr(int f);
    cfg_write(f, 12'h048, 32'h0000_8000, 4'b0010);
  endtask

  // Polls VF_ID until the VF's BAR answers again, returns the cycle it did
  task wait_vf_ready(int f, int timeout, output longint unsigned ready_cycle,
                     output bit ready);
    longint unsigned start = vif.cycle;
    ready = 0;
    while (vif.cycle < start + timeout && !ready) begin
      bit [63:0] data;
      bit [2:0] status;
      mmio_read_raw(bar_address(f, 20'h0), 8, data, status);
      ready = status == 3'b000 && data[6:0] == f;
    end
    ready_cycle = vif.cycle;
  endtask

  // ===========================================================================
  // Interrupts and fault queue
  // ===========================================================================

  function bit [63:0] msix_address(int f, int vector);
    return 64'hFEE0_0000 + 64'(f) * 256 + 64'(vector) * 4;
  endfunction

  task msix_setup(int f, int vector);
    bit [19:0] table_offset = (f == 0) ? 20'hF0000 : 20'h01000;
    mmio_write(f, table_offset + 20'(16 * vector), msix_address(f, vector));
    mmio_write(f, table_offset + 20'(16 * vector) + 8, {32'h0, 16'hC0DE, 8'(f), 8'(vector)});
    cfg_write(f, 12'h080, 32'h8000_0000, 4'b1100);
  endtask

  task fault_queue_setup(int size_log = 6);
    bit [63:0] base = host.alloc(16 << size_log, 4096, 1);
    mmio_write(0, 20'h30000, base);
    mmio_write(0, 20'h30008, 64'h100 | size_log);
  endtask

  // ===========================================================================
  // Translation and rings
  // ===========================================================================

  task translation_setup(int f, int levels);
    tables[f] = new(host, levels);
    mmio_write(0, 20'h10000 + 20'(16 * f), tables[f].root);
    mmio_write(0, 20'h10008 + 20'(16 * f), 64'h100 | levels);
  endtask

  // Ring memory for function f at iova, mapped through its tables for a VF
  function bit [63:0] ring_memory(int f, bit [63:0] iova, int size_log);
    if (f == 0) return host.alloc(16 << size_log, 4096);
    void'(tables[f].map_buffer(iova, 16 << size_log));
    return iova;
  endfunction

  task queue_assign(int q, int f, int local_queue);
    mmio_write(0, 20'h24000 + 20'(8 * q), 64'h1_0000 | (local_queue << 8) | f);
  endtask

  // Programs one ring of pair q through the PF view
  task ring_setup(int q, bit tx, bit [63:0] base, int size_log, int vector, bit irq);
    bit [19:0] block = 20'h20000 + 20'(64 * q) + (tx ? 20'h20 : 20'h0);
    mmio_write(0, block, base);
    mmio_write(0, block + 8, (irq << 24) | (vector << 16) | (1 << 8) | size_log);
  endtask

  // Writes a descriptor into ring memory of function f
  function void write_descriptor(int f, bit [63:0] ring_base, int index, bit [63:0] buffer,
                                 int length);
    bit [63:0] phys;
    bit [63:0] slot = ring_base + 16 * index;
    if (f != 0) begin
      walk_result_t result = hep_page_table::walk(host, tables[f].root, tables[f].levels, slot,
                                                  ACCESS_READ, 1);
      phys = result.phys;
    end else begin
      phys = slot;
    end
    host.write64(phys, buffer);
    host.write64(phys + 8, 64'(length[15:0]));
  endfunction

  task ring_tail(int q, bit tx, int tail);
    mmio_write(0, 20'h20000 + 20'(64 * q) + (tx ? 20'h38 : 20'h18), tail);
  endtask

  // ===========================================================================
  // Invalidation commands
  // ===========================================================================

  // Builds the command and queues it with the write of INV_RECORD
  task invalidate(int f, int scope, bit [63:0] iova, longint unsigned bytes,
                  bit [31:0] cookie, bit [63:0] record, bit queue = 1);
    mmio_write(0, 20'h18000, {cookie, 22'h0, 2'(scope), 1'b0, 7'(f)});
    mmio_write(0, 20'h18008, iova);
    mmio_write(0, 20'h18010, bytes);
    if (queue) mmio_write(0, 20'h18018, record);
  endtask

  // Index in the host write record of the completion record at address, or -1
  function int record_write(bit [63:0] address, bit [31:0] cookie);
    foreach (host.writes[i])
      if (host.writes[i].address == address && host.writes[i].bytes.size() == 8 &&
          {host.writes[i].bytes[3], host.writes[i].bytes[2], host.writes[i].bytes[1],
           host.writes[i].bytes[0]} == cookie)
        return i;
    return -1;
  endfunction

  task wait_record(bit [63:0] address, bit [31:0] cookie, int timeout, output int index);
    longint unsigned start = vif.cycle;
    index = record_write(address, cookie);
    while (index < 0 && vif.cycle < start + timeout) begin
      wait_cycles(4);
      index = record_write(address, cookie);
    end
    if (hep_check::ok(index >= 0, $sformatf("no completion record for cookie %0h within %0d cycles",
                                            cookie, timeout)))
      hep_check::equal({host.writes[index].bytes[7], host.writes[index].bytes[6],
                        host.writes[index].bytes[5], host.writes[index].bytes[4]}, 1,
                       "completion record bytes 4 to 7");
  endtask

  // ===========================================================================
  // Classification settings
  // ===========================================================================

  task instance_map(int port, int vlan, int f, bit valid = 1);
    mmio_write(0, 20'h50000 + 20'(8 * (port * 4096 + vlan)), (valid << 8) | f);
    flush_writes();
  endtask

  task default_action(int f, action_kind_e kind, int local_queue = 0);
    mmio_write(0, 20'h60000 + 20'(8 * f), (local_queue << 8) | kind);
    flush_writes();
  endtask

  // Queues a flow command in the window of f and checks its result
  task flow_command(int window, flow_key_t key, action_kind_e kind, int local_queue,
                    flow_op_e op, bit [15:0] cookie);
    bit [19:0] base = (window == 0) ? 20'h40000 : 20'h00200;
    bit [63:0] words[5];
    bit [63:0] result;
    int expected_index = model.flow_results[window].size();
    hep_ref_model::words_of_key(key, words);
    for (int i = 0; i < 5; i++) mmio_write(window, base + 20'(8 * i), words[i]);
    mmio_write(window, base + 20'h28, (local_queue << 8) | kind);
    mmio_write(window, base + 20'h30, (cookie << 16) | op);
    for (int tries = 0; tries < 64; tries++) begin
      mmio_read(window, base + 20'h40, result);
      if (result[63] || hep_check::errors > 0) break;
      wait_cycles(32);
    end
    if (hep_check::ok(result[63], $sformatf("no flow result for cookie %0h", cookie)) &&
        model.flow_results[window].size() > expected_index) begin
      bit [31:0] expected = model.flow_results[window].pop_back();
      hep_check::equal(result[31:16], expected[31:16], "flow result cookie");
      hep_check::equal(result[2:0], expected[2:0], "flow result code");
    end
  endtask

  // Queues a flow command without waiting for its result
  task flow_queue(int window, flow_key_t key, action_kind_e kind, int local_queue,
                  flow_op_e op, bit [15:0] cookie);
    bit [19:0] base = (window == 0) ? 20'h40000 : 20'h00200;
    bit [63:0] words[5];
    hep_ref_model::words_of_key(key, words);
    for (int i = 0; i < 5; i++) mmio_write(window, base + 20'(8 * i), words[i]);
    mmio_write(window, base + 20'h28, (local_queue << 8) | kind);
    mmio_write(window, base + 20'h30, (cookie << 16) | op);
  endtask

  // Pops every result of a window and compares them in order with the model
  task flow_results_expect(int window, string what);
    bit [19:0] base = (window == 0) ? 20'h40000 : 20'h00200;
    bit [63:0] result;
    int popped = 0;
    forever begin
      mmio_read(window, base + 20'h40, result);
      if (!result[63] || popped > FLOW_RESULT_DEPTH) break;
      popped++;
      if (hep_check::ok(model.flow_results[window].size() > 0,
                        $sformatf("%s: result of cookie %0h not expected", what, result[31:16]))) begin
        bit [31:0] expected = model.flow_results[window].pop_front();
        hep_check::equal(result[31:16], expected[31:16], {what, ": result cookie"});
        hep_check::equal(result[2:0], expected[2:0], {what, ": result code"});
      end
    end
    hep_check::equal(model.flow_results[window].size(), 0, {what, ": results expected and not read"});
    model.flow_results[window].delete();
  endtask

  task acl_commit(int rule, bit [63:0] value[5], bit [63:0] mask[5], action_kind_e kind,
                  int local_queue = 0, bit valid = 1);
    for (int i = 0; i < 5; i++) begin
      mmio_write(0, 20'h70000 + 20'(8 * i), value[i]);
      mmio_write(0, 20'h70028 + 20'(8 * i), mask[i]);
    end
    mmio_write(0, 20'h70050, (local_queue << 8) | kind);
    mmio_write(0, 20'h70058, (valid << 16) | rule);
    flush_writes();
  endtask

  // A read returns only after every earlier posted write has taken effect,
  // so traffic sent after it sees the new settings, as the model assumes
  task flush_writes();
    bit [63:0] unused_value;
    mmio_read(0, 20'h00000, unused_value);
  endtask

  // ===========================================================================
  // Counters
  // ===========================================================================

  task snapshot(int f, output longint unsigned values[NUM_COUNTERS], output bit done);
    bit [63:0] status;
    int errors_before = hep_check::errors;
    done = 0;
    mmio_write(0, 20'h80000, f);
    for (int tries = 0; tries < 64 && !done; tries++) begin
      mmio_read(0, 20'h80008, status);
      done = status[0] && status[14:8] == f;
      if (hep_check::errors > errors_before) break;
    end
    hep_check::ok(done, $sformatf("snapshot of row %0d never done", f));
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      bit [63:0] value;
      mmio_read(0, 20'h80100 + 20'(8 * c), value);
      values[c] = value[47:0];
    end
  endtask

  // Compares rows with the model, all rows touched by the model and the PF row
  task check_counters(bit all_rows = 0);
    for (int f = 0; f < NUM_FUNC; f++) begin
      longint unsigned values[NUM_COUNTERS];
      bit done;
      if (!all_rows && f != 0 && !model.row_touched[f]) continue;
      snapshot(f, values, done);
      if (!done) return;
      for (int c = 0; c < NUM_COUNTERS; c++)
        hep_check::equal(values[c], model.counters[f][c],
                         $sformatf("counter %0d %s of row %0d", c, counter_e'(c), f));
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function hep_outcome send_frame(int port, hep_frame frame);
    mac_rx[port].send(frame);
    return model.receive(frame, port);
  endfunction

  // Waits until the MACs are idle and every expected effect is seen, then drains
  task wait_quiet(int timeout, int drain = 600);
    int waited = 0;
    int activity = -1;
    int still = 0;
    while (waited < timeout) begin
      bit idle = !mac_rx[0].busy() && !mac_rx[1].busy();
      if (settle_quiet == 0 && idle && board.ports_complete() && board.rings_complete())
        break;
      if (settle_quiet > 0) begin
        int now = host.writes.size() + mac_tx[0].received.size() + mac_tx[1].received.size();
        if (now != activity || !idle || responder.pending.size() > 0 ||
            vif.cycle < responder.last_lost_cycle + lost_read_wait) begin
          activity = now;
          still = 0;
        end else if (still >= settle_quiet && board.tx_rings_complete()) begin
          break;
        end
        still += 16;
      end
      wait_cycles(16);
      waited += 16;
    end
    hep_check::ok(waited < timeout, $sformatf("traffic not finished within %0d cycles", timeout));
    wait_cycles(drain);
  endtask

  task wait_mac_idle(int drain);
    while (mac_rx[0].busy() || mac_rx[1].busy()) wait_cycles(1);
    wait_cycles(drain);
  endtask

  // Settles the received frames whose outcome the specification leaves open,
  // with the counters of every row they may touch
  task settle_rx();
    longint unsigned seen[NUM_FUNC][NUM_COUNTERS];
    bit rows[NUM_FUNC];
    board.open_rows(rows);
    for (int f = 0; f < NUM_FUNC; f++) if (rows[f]) begin
      longint unsigned values[NUM_COUNTERS];
      bit done;
      snapshot(f, values, done);
      if (!done) return;
      for (int c = 0; c < NUM_COUNTERS; c++) seen[f][c] = values[c];
    end
    board.settle_rx(seen, rows);
  endtask

  task check_all(bit all_rows = 0);
    board.check_ports();
    board.check_rings();
    void'(board.check_messages());
    board.check_faults();
    check_counters(all_rows);
  endtask

endclass
