// =============================================================================
// hep_scoreboard.svh : comparison of observed effects with the model
// =============================================================================

class hep_scoreboard;

  hep_ref_model     model;
  hep_host_mem      host;
  hep_mac_tx_sink   sinks[NUM_PORTS];
  int               matched[NUM_PORTS];
  bit [63:0]        msix_window_start = 64'hFEE0_0000;
  bit [63:0]        msix_window_stop  = 64'hFEF0_0000;
  longint unsigned  messages_from = 0;
  longint unsigned  faults_from = 0;

  function new(hep_ref_model model, hep_host_mem host);
    this.model = model;
    this.host = host;
  endfunction

  // ===========================================================================
  // Frames on the MAC TX ports
  // ===========================================================================

  function int expected_on_port(int port);
    int count = 0;
    foreach (model.outcomes[i]) begin
      hep_outcome outcome = model.outcomes[i];
      if (outcome.kind == OUT_FORWARD && outcome.port != port) count++;
      if (outcome.kind == OUT_TX_SENT && outcome.port == port) count++;
    end
    return count;
  endfunction

  function bit ports_complete();
    for (int p = 0; p < NUM_PORTS; p++)
      if (sinks[p].received.size() < expected_on_port(p)) return 0;
    return 1;
  endfunction

  // Every frame out of a port matches exactly one expected frame
  function void check_ports();
    for (int p = 0; p < NUM_PORTS; p++) begin
      hep_frame expected[$];
      bit host_frame[$];
      foreach (model.outcomes[i]) begin
        hep_outcome outcome = model.outcomes[i];
        if ((outcome.kind == OUT_FORWARD && outcome.port != p) ||
            (outcome.kind == OUT_TX_SENT && outcome.port == p)) begin
          expected.push_back(outcome.frame);
          host_frame.push_back(outcome.kind == OUT_TX_SENT);
        end
      end
      foreach (sinks[p].received[r]) begin
        hep_frame seen = sinks[p].received[r];
        int found = -1;
        foreach (expected[e]) if (expected[e].same_bytes(seen.bytes)) begin
          found = e;
          break;
        end
        if (found < 0) describe_near_miss(seen, expected, host_frame);
        if (hep_check::ok(found >= 0, $sformatf("port %0d sent a frame of %0d bytes that no model outcome sends there",
                                               p, seen.length()))) begin
          if (host_frame[found])
            hep_check::equal(seen.gap_cycles, 0,
                             $sformatf("idle cycles inside a host frame of %0d bytes on port %0d",
                                       seen.length(), p));
          expected.delete(found);
          host_frame.delete(found);
        end
      end
      hep_check::equal(expected.size(), 0,
                       $sformatf("frames expected on port %0d and not sent", p));
      foreach (expected[e])
        if (e < 5) $display("  missing on port %0d: %s", p, expected[e].describe());
    end
  endfunction

  // Names the expected frame of the same length and its first differing byte
  function void describe_near_miss(hep_frame seen, hep_frame expected[$], bit host_frame[$]);
    foreach (expected[e]) if (expected[e].length() == seen.length()) begin
      int differ = 0;
      int first = -1;
      int last = -1;
      foreach (seen.bytes[i]) if (seen.bytes[i] != expected[e].bytes[i]) begin
        if (first < 0) first = i;
        last = i;
        differ++;
      end
      $display("  near miss: %s %s differs in %0d bytes from byte %0d to %0d (seen %02h, expected %02h), %0d idle cycles",
               host_frame[e] ? "TX" : "forwarded", expected[e].describe(), differ, first, last,
               seen.bytes[first], expected[e].bytes[first], seen.gap_cycles);
    end
  endfunction

  // After a reset cut the traffic: every frame that left a port is one that the
  // model sends there, and frames may be missing
  function void check_ports_sent();
    for (int p = 0; p < NUM_PORTS; p++) begin
      hep_frame expected[$];
      bit host_frame[$];
      foreach (model.outcomes[i]) begin
        hep_outcome outcome = model.outcomes[i];
        if ((outcome.kind == OUT_FORWARD && outcome.port != p) ||
            (outcome.kind == OUT_TX_SENT && outcome.port == p)) begin
          expected.push_back(outcome.frame);
          host_frame.push_back(outcome.kind == OUT_TX_SENT);
        end
      end
      foreach (sinks[p].received[r]) begin
        int found = -1;
        foreach (expected[e]) if (expected[e].same_bytes(sinks[p].received[r].bytes)) begin
          found = e;
          break;
        end
        if (found < 0) describe_near_miss(sinks[p].received[r], expected, host_frame);
        if (hep_check::ok(found >= 0, $sformatf("port %0d sent a frame of %0d bytes across a reset that no model outcome sends there",
                                               p, sinks[p].received[r].length()))) begin
          expected.delete(found);
          host_frame.delete(found);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Rings: writebacks, data and order
  // ===========================================================================

  function bit [63:0] ring_slot_phys(int f, hep_ring_model ring, int index);
    bit [63:0] phys;
    if (!model.translate_quiet(f, ring.base + 16 * index, ACCESS_WRITE, phys)) return 0;
    return phys;
  endfunction

  function bit written_back(int f, hep_ring_model ring, int index);
    bit [63:0] slot = ring_slot_phys(f, ring, index);
    return slot != 0 && host.read8(slot + 11)[0];
  endfunction

  function bit rings_complete();
    foreach (model.rx_ring[q]) begin
      if (!ring_complete(q, model.rx_ring[q])) return 0;
      if (!ring_complete(q, model.tx_ring[q])) return 0;
    end
    return 1;
  endfunction

  // A ring whose own memory no longer translates cannot be written back
  function bit ring_complete(int q, hep_ring_model ring);
    foreach (ring.used[index])
      if (ring_slot_phys(model.qmap_func[q], ring, index) != 0 &&
          !written_back(model.qmap_func[q], ring, index))
        return 0;
    return 1;
  endfunction

  function bit in_own_ring(int f, bit [63:0] iova);
    foreach (model.qmap_valid[q]) if (model.qmap_valid[q] && model.qmap_func[q] == f) begin
      hep_ring_model rings[2] = '{model.rx_ring[q], model.tx_ring[q]};
      foreach (rings[r])
        if (rings[r].size_log > 0 && iova >= rings[r].base &&
            iova < rings[r].base + 16 * rings[r].size())
          return 1;
    end
    return 0;
  endfunction

  function void gather_frame(hep_outcome outcome, int length, ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < length; i++) begin
      int page = int'(((outcome.buffer & 64'hFFF) + i) >> 12);
      bit [63:0] base = (page == 0) ? outcome.phys[0] - (outcome.buffer & 64'hFFF)
                                    : outcome.phys[page];
      bytes.push_back(host.read8((base & ~64'hFFF) + ((outcome.buffer + i) & 64'hFFF)));
    end
  endfunction

  // Checks the writeback of every used descriptor and the data of delivered frames
  function void check_ring(int q, bit tx);
    hep_ring_model ring = tx ? model.tx_ring[q] : model.rx_ring[q];
    int f = model.qmap_func[q];
    hep_outcome delivered[$];
    bit matched_frame[int];
    foreach (ring.used[index]) begin
      hep_outcome outcome = ring.used[index];
      bit [63:0] slot = ring_slot_phys(f, ring, index);
      byte unsigned wb[$];
      string where = $sformatf("%s ring of pair %0d descriptor %0d", tx ? "TX" : "RX", q, index);
      if (slot == 0 && outcome.fault != null && outcome.fault.reason == XL_VF_DISABLED) continue;
      if (!hep_check::ok(slot != 0, {where, ": ring memory not mapped"})) continue;
      host.read_bytes(slot, 16, wb);
      if (!hep_check::ok(wb[11][0], {where, ": not written back"})) continue;
      hep_check::equal({wb[7], wb[6], wb[5], wb[4], wb[3], wb[2], wb[1], wb[0]},
                       outcome.buffer, {where, " buffer address"});
      hep_check::equal(wb[10], outcome.wb_status, {where, " status"});
      hep_check::equal({wb[12], wb[13], wb[14], wb[15]}, 0, {where, " reserved bytes"});
      if (!tx && outcome.wb_status == DESC_ST_OK) delivered.push_back(outcome);
      else hep_check::equal({wb[9], wb[8]}, outcome.wb_length, {where, " length"});
    end

    // Delivered frames may take the descriptors in another order. Matches are
    // kept aside, so that the outcomes stay whole for a later check.
    foreach (delivered[i]) begin
      hep_outcome outcome = delivered[i];
      bit [63:0] slot = ring_slot_phys(f, ring, outcome.index);
      int length = int'({host.read8(slot + 9), host.read8(slot + 8)});
      byte unsigned bytes[$];
      int found = -1;
      gather_frame(outcome, length, bytes);
      foreach (delivered[j]) if (!matched_frame.exists(j) && delivered[j].frame != null &&
                                 delivered[j].frame.same_bytes(bytes)) begin
        found = j;
        break;
      end
      if (hep_check::ok(found >= 0, $sformatf("RX pair %0d descriptor %0d holds %0d bytes that match no delivered frame",
                                             q, outcome.index, length))) begin
        matched_frame[found] = 1;
        check_order(outcome, slot, length, ring, f);
      end
    end
  endfunction

  // Data writes, then the writeback, then an MSI-X message of the ring
  function void check_order(hep_outcome outcome, bit [63:0] slot, int length,
                            hep_ring_model ring, int f);
    longint data_sequence = -1;
    longint writeback_sequence = host.last_write_to(slot, 16);
    longint message_sequence = -1;
    for (int page = 0; page < outcome.phys.size(); page++) begin
      bit [63:0] start = outcome.phys[page];
      int bytes = (page == 0) ? 4096 - int'(outcome.buffer & 64'hFFF) : 4096;
      longint seen = host.last_write_to(start, (bytes < length) ? bytes : length);
      if (seen > data_sequence) data_sequence = seen;
    end
    hep_check::ok(data_sequence >= 0 && data_sequence < writeback_sequence,
                  $sformatf("pair %0d descriptor %0d: data write %0d not before writeback %0d",
                            outcome.pair, outcome.index, data_sequence, writeback_sequence));
    if (!ring.irq_enable || !model.msix_enable[f] || model.msix_masked[f][ring.vector]) return;
    foreach (host.writes[i]) begin
      host_write_t write = host.writes[i];
      if (write.link_order > writeback_sequence && write.address == model.msix_address[f][ring.vector]) begin
        message_sequence = write.link_order;
        break;
      end
    end
    hep_check::ok(message_sequence > writeback_sequence,
                  $sformatf("pair %0d descriptor %0d: no MSI-X message after writeback %0d",
                            outcome.pair, outcome.index, writeback_sequence));
  endfunction

  function void check_rings();
    foreach (model.rx_ring[q]) begin
      if (model.rx_ring[q].used.size() > 0) check_ring(q, 0);
      if (model.tx_ring[q].used.size() > 0) check_ring(q, 1);
    end
  endfunction

  // ===========================================================================
  // MSI-X messages: address, data and requester of a programmed vector
  // ===========================================================================

  function int check_messages();
    int messages = 0;
    foreach (host.writes[i]) begin
      host_write_t write = host.writes[i];
      int owner = -1;
      int vector = -1;
      if (write.address < msix_window_start || write.address >= msix_window_stop ||
          write.link_order < messages_from)
        continue;
      messages++;
      for (int f = 0; f < NUM_FUNC; f++)
        for (int v = 0; v < PF_VECTORS; v++)
          if (model.msix_address[f][v] == write.address && owner < 0) begin
            owner = f;
            vector = v;
          end
      if (!hep_check::ok(owner >= 0, $sformatf("MSI-X write to %h of no vector", write.address)))
        continue;
      hep_check::equal(write.bytes.size(), 4, "MSI-X message length");
      hep_check::equal({write.bytes[3], write.bytes[2], write.bytes[1], write.bytes[0]},
                       model.msix_data[owner][vector], "MSI-X message data");
      hep_check::equal(write.requester_id, model.requester_id(owner), "MSI-X requester ID");
    end
    return messages;
  endfunction

  // ===========================================================================
  // Fault records in host memory
  // ===========================================================================

  function void check_faults();
    hep_fault expected[$] = model.faults;
    int size = 1 << model.fq_size_log;
    int records = 0;
    if (!model.fq_enable) return;
    foreach (host.writes[i]) begin
      host_write_t write = host.writes[i];
      if (write.address < model.fq_base || write.address >= model.fq_base + 16 * size ||
          write.link_order < faults_from)
        continue;
      for (int offset = 0; offset + 16 <= write.bytes.size(); offset += 16) begin
        bit [63:0] iova;
        int found = -1;
        records++;
        for (int b = 0; b < 8; b++) iova[8*b +: 8] = write.bytes[offset + b];
        hep_check::ok(write.bytes[offset + 11] == 1 &&
                      {write.bytes[offset + 12], write.bytes[offset + 13],
                       write.bytes[offset + 14], write.bytes[offset + 15]} == 0,
                      "fault record bytes 11 to 15");
        foreach (expected[e])
          if (expected[e].func == write.bytes[offset + 8] &&
              expected[e].reason == write.bytes[offset + 9] &&
              expected[e].access == write.bytes[offset + 10] &&
              expected[e].iova[63:12] == iova[63:12]) begin
            found = e;
            break;
          end
        if (found < 0 && write.bytes[offset + 9] == XL_VF_DISABLED &&
            in_own_ring(write.bytes[offset + 8], iova))
          continue;
        if (hep_check::ok(found >= 0,
                          $sformatf("fault record iova %h func %0d reason %0d access %0d not expected",
                                    iova, write.bytes[offset + 8], write.bytes[offset + 9],
                                    write.bytes[offset + 10])))
          expected.delete(found);
      end
    end
    hep_check::equal(expected.size(), 0, "fault records expected and not written");
    foreach (expected[e]) if (e < 5) $display("  missing %s", expected[e].describe());
  endfunction

endclass
