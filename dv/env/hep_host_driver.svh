// =============================================================================
// hep_host_driver.svh : host driver model that services rings under load
// =============================================================================

class hep_driven_ring;

  int              pair;
  bit              tx;
  int              func;
  bit [63:0]       base;
  int              size;
  int              window;
  int              buffer_bytes;
  int              stride;

  // Ring state as the driver keeps it
  int              tail = 0;
  int              head = 0;
  int              posted = 0;
  bit [63:0]       slot_phys[int];
  bit [63:0]       slot_buffer[int];
  int              slot_length[int];

  // Buffers: recycled ones first, a fresh one at a set rate
  bit [63:0]       free_buffers[$];
  bit [63:0]       cursor;
  int              fresh_per_mille = 0;
  longint unsigned fresh_count = 0;
  longint unsigned cold_pages = 0;

  // TX frame lengths of this ring, 0 for the driver's own
  int              length_min = 0;
  int              length_max = 0;

  // A halted ring is no longer serviced, as after a reset of its function
  bit              halted = 0;

  // Reposts waiting for the driver delay, as due cycles
  longint unsigned due[$];
  bit [63:0]       due_buffer[$];

  // RX frames the model delivered into this ring and not yet seen
  hep_outcome      waiting[$];

  // Figures
  longint unsigned written_back = 0;
  longint unsigned frames_ok = 0;
  longint unsigned frame_bytes = 0;
  longint unsigned page_uses = 0;
  longint          last_writeback_order = -1;
  longint unsigned doorbells = 0;

endclass

class hep_host_driver;

  hep_env          env;
  hep_driven_ring  rings[$];
  int              delay = 200;
  int              doorbell_batch = 8;
  bit              running = 0;
  bit              stopped = 0;
  bit              refill = 1;

  // TX frames are built by the driver with a sequence number in their payload
  int              tx_length_min = 256;
  int              tx_length_max = 256;
  longint unsigned tx_sequence = 0;

  // Leaf entries of buffer pages, to tell IOTLB misses from other reads
  bit              leaf_slot[bit [63:0]];
  longint unsigned mismatches = 0;

  function new(hep_env env);
    this.env = env;
  endfunction

  // ===========================================================================
  // Set-up
  // ===========================================================================

  // Ring memory is mapped once and the physical address of every slot kept
  function hep_driven_ring add_ring(int pair, bit tx, int f, bit [63:0] ring_iova, int size_log,
                                    int window, bit [63:0] buffer_iova, int buffer_bytes,
                                    int stride, int fresh_per_mille);
    hep_driven_ring ring = new();
    ring.pair = pair;
    ring.tx = tx;
    ring.func = f;
    ring.size = 1 << size_log;
    ring.window = (window < ring.size - 1) ? window : ring.size - 1;
    ring.buffer_bytes = buffer_bytes;
    ring.stride = stride;
    ring.cursor = buffer_iova;
    ring.fresh_per_mille = fresh_per_mille;
    ring.base = env.ring_memory(f, ring_iova, size_log);
    for (int i = 0; i < ring.size; i++) begin
      bit [63:0] phys = ring.base + 16 * i;
      if (f != 0) begin
        walk_result_t result = hep_page_table::walk(env.host, env.tables[f].root,
                                                    env.tables[f].levels, phys, ACCESS_READ, 1);
        phys = result.phys;
      end
      ring.slot_phys[i] = phys;
    end
    rings.push_back(ring);
    return ring;
  endfunction

  // A fresh buffer at the ring's cursor, mapping pages as the cursor enters them
  function bit [63:0] fresh_buffer(hep_driven_ring ring);
    bit [63:0] buffer = ring.cursor;
    bit [63:0] page = buffer & ~64'hFFF;
    bit [63:0] stop = buffer + ring.buffer_bytes;
    for (bit [63:0] p = page; p < stop; p += 4096) begin
      if (ring.func == 0) continue;
      if (env.tables[ring.func].entry_address(p, 1, 0) != 0 &&
          env.host.read64(env.tables[ring.func].entry_address(p, 1, 0))[PTE_PRESENT])
        continue;
      void'(env.tables[ring.func].map_buffer(p, 4096));
      leaf_slot[env.tables[ring.func].entry_address(p, 1, 0)] = 1;
      ring.cold_pages++;
    end
    ring.cursor += ring.stride;
    ring.fresh_count++;
    return buffer;
  endfunction

  function bit [63:0] next_buffer(hep_driven_ring ring);
    if (ring.free_buffers.size() > 0 && $urandom_range(999) >= ring.fresh_per_mille)
      return ring.free_buffers.pop_back();
    return fresh_buffer(ring);
  endfunction

  function bit [63:0] buffer_phys(int f, bit [63:0] iova);
    bit [63:0] phys;
    if (f == 0) return iova;
    void'(env.model.translate_quiet(f, iova, ACCESS_READ, phys));
    return phys;
  endfunction

  // Writes one descriptor at the ring's tail, with a fresh TX frame behind it
  function void post_one(hep_driven_ring ring, bit [63:0] buffer);
    int length = ring.buffer_bytes;
    if (ring.tx) begin
      int low = (ring.length_min > 0) ? ring.length_min : tx_length_min;
      int high = (ring.length_max > 0) ? ring.length_max : tx_length_max;
      length = low + $urandom_range(high - low);
      fill_tx(ring, buffer, length);
      buffer_reads(ring, buffer, length, 0, 0);
    end
    env.write_descriptor(ring.func, ring.base, ring.tail, buffer, length);
    ring.slot_buffer[ring.tail] = buffer;
    ring.slot_length[ring.tail] = length;
    ring.tail = (ring.tail + 1) % ring.size;
    ring.posted++;
  endfunction

  // TX payload: a sequence number, then a pattern, so every frame is unique
  function void fill_tx(hep_driven_ring ring, bit [63:0] buffer, int length);
    bit [63:0] sequence_number = tx_sequence++;
    for (int b = 0; b < length; b += 4096 - int'((buffer + b) & 64'hFFF)) begin
      bit [63:0] phys = buffer_phys(ring.func, buffer + b);
      int chunk = 4096 - int'((buffer + b) & 64'hFFF);
      if (chunk > length - b) chunk = length - b;
      for (int i = 0; i < chunk; i++) begin
        int offset = b + i;
        byte unsigned value = (offset < 8) ? sequence_number[8*offset +: 8]
                                           : 8'(offset + sequence_number * 7);
        env.host.write8(phys + i, value);
      end
    end
  endfunction

  // Forbids or allows reads of a TX buffer, page by page for a VF
  function void buffer_reads(hep_driven_ring ring, bit [63:0] buffer, int length, bit forbid,
                             longint unsigned from_cycle);
    for (int b = 0; b < length; b += 4096 - int'((buffer + b) & 64'hFFF)) begin
      bit [63:0] phys = buffer_phys(ring.func, buffer + b);
      int chunk = 4096 - int'((buffer + b) & 64'hFFF);
      if (chunk > length - b) chunk = length - b;
      if (forbid)
        env.monitor.forbid_reads(ring.func, phys, chunk, from_cycle,
                                 $sformatf("the writeback with status 3 of TX pair %0d",
                                           ring.pair));
      else
        env.monitor.allow_reads(ring.func, phys, chunk);
    end
  endfunction

  // Posts the first window of descriptors and rings the doorbell
  task fill(hep_driven_ring ring);
    while (ring.posted < ring.window) post_one(ring, next_buffer(ring));
    env.ring_tail(ring.pair, ring.tx, ring.tail);
    ring.doorbells++;
  endtask

  // ===========================================================================
  // Service loop
  // ===========================================================================

  task run();
    running = 1;
    stopped = 0;
    while (!stopped) begin
      env.wait_cycles(4);
      foreach (rings[r]) begin
        if (rings[r].halted) continue;
        collect(rings[r]);
        repost(rings[r]);
      end
    end
    running = 0;
  endtask

  function void collect(hep_driven_ring ring);
    while (ring.posted > 0 && env.host.read8(ring.slot_phys[ring.head] + 11)[0]) begin
      check_writeback(ring, ring.head);
      ring.due.push_back(env.vif.cycle + delay);
      ring.due_buffer.push_back(ring.slot_buffer[ring.head]);
      ring.head = (ring.head + 1) % ring.size;
      ring.posted--;
      ring.written_back++;
    end
  endfunction

  // Buffers whose delay has passed go back on the ring in batches
  task repost(hep_driven_ring ring);
    int ready = 0;
    foreach (ring.due[i]) if (ring.due[i] <= env.vif.cycle) ready++;
    if (ready == 0) return;
    if (ready < doorbell_batch && ring.due[0] + delay > env.vif.cycle) return;
    repeat (ready) begin
      void'(ring.due.pop_front());
      ring.free_buffers.push_back(ring.due_buffer.pop_front());
      if (refill && ring.posted < ring.window) post_one(ring, next_buffer(ring));
    end
    if (!refill) return;
    env.ring_tail(ring.pair, ring.tx, ring.tail);
    ring.doorbells++;
  endtask

  // ===========================================================================
  // Writeback checks against the model
  // ===========================================================================

  function void check_writeback(hep_driven_ring ring, int index);
    byte unsigned wb[$];
    bit [63:0] slot = ring.slot_phys[index];
    bit [63:0] buffer;
    int length;
    int status;
    hep_ring_model model_ring = ring.tx ? env.model.tx_ring[ring.pair]
                                        : env.model.rx_ring[ring.pair];
    string where = $sformatf("%s ring of pair %0d descriptor %0d", ring.tx ? "TX" : "RX",
                             ring.pair, index);
    env.host.read_bytes(slot, 16, wb);
    buffer = {wb[7], wb[6], wb[5], wb[4], wb[3], wb[2], wb[1], wb[0]};
    length = int'({wb[9], wb[8]});
    status = wb[10];
    hep_check::equal(buffer, ring.slot_buffer[index], {where, " buffer address"});
    hep_check::equal({wb[12], wb[13], wb[14], wb[15]}, 0, {where, " reserved bytes"});
    ring.last_writeback_order = env.host.last_write_to(slot, 16);

    if (ring.tx) begin
      hep_outcome expected = model_ring.used.exists(index) ? model_ring.used[index] : null;
      if (hep_check::ok(expected != null, {where, ": written back with no model outcome"})) begin
        hep_check::equal(status, expected.wb_status, {where, " status"});
        hep_check::equal(length, expected.wb_length, {where, " length"});
        model_ring.used.delete(index);
      end
      if (status == DESC_ST_OK) begin
        ring.frames_ok++;
        ring.frame_bytes += length;
      end
      // A read error ends every read of the frame at its writeback
      if (status == DESC_ST_READ_ERROR) begin
        longint unsigned written = env.vif.cycle;
        for (int i = env.host.writes.size() - 1; i >= 0; i--)
          if (env.host.writes[i].link_order == ring.last_writeback_order) begin
            written = env.host.writes[i].cycle;
            break;
          end
        buffer_reads(ring, buffer, ring.slot_length[index], 1, written);
      end
      return;
    end

    if (!hep_check::equal(status, DESC_ST_OK, {where, " status"})) begin
      mismatches++;
      return;
    end
    begin
      byte unsigned bytes[$];
      bit [63:0] pages[$];
      int found = -1;
      hep_fault fault = env.model.translate_range(ring.func, buffer, length, ACCESS_WRITE, pages);
      if (!hep_check::ok(fault == null, {where, ": buffer no longer translates"})) return;
      for (int i = 0; i < length; i++) begin
        int page = int'(((buffer & 64'hFFF) + i) >> 12);
        bytes.push_back(env.host.read8((pages[page] & ~64'hFFF) | ((buffer + i) & 64'hFFF)));
      end
      foreach (ring.waiting[w])
        if (ring.waiting[w].frame.same_bytes(bytes)) begin
          found = w;
          break;
        end
      if (!hep_check::ok(found >= 0, $sformatf("%s holds %0d bytes that match no frame delivered to it",
                                              where, length))) begin
        mismatches++;
        return;
      end
      model_ring.used.delete(ring.waiting[found].index);
      ring.waiting[found].frame.done_cycle = env.vif.cycle;
      ring.waiting.delete(found);
      ring.frames_ok++;
      ring.frame_bytes += length;
      ring.page_uses += pages.size();

      // Data before writeback
      foreach (pages[p]) begin
        bit [63:0] start = (p == 0) ? pages[0] : pages[p] & ~64'hFFF;
        int span = (p == 0) ? 4096 - int'(buffer & 64'hFFF) : 4096;
        int remaining = length - ((p == 0) ? 0 : 4096 * p - int'(buffer & 64'hFFF));
        longint seen = env.host.last_write_to(start, (span < remaining) ? span : remaining);
        hep_check::ok(seen >= 0 && seen < ring.last_writeback_order,
                      $sformatf("%s: data write %0d not before writeback %0d", where, seen,
                                ring.last_writeback_order));
      end
    end
  endfunction

  // Frames the model delivers are handed to the ring that will report them
  function void expect_outcome(hep_outcome outcome);
    if (outcome.kind != OUT_DELIVER) return;
    foreach (rings[r])
      if (!rings[r].tx && rings[r].pair == outcome.pair) begin
        rings[r].waiting.push_back(outcome);
        return;
      end
  endfunction

  function int waiting_frames();
    int count = 0;
    foreach (rings[r]) count += rings[r].waiting.size();
    return count;
  endfunction

  // Posted TX descriptors not yet written back
  function int tx_posted();
    int count = 0;
    foreach (rings[r])
      if (rings[r].tx && !rings[r].halted) count += rings[r].posted + rings[r].due.size();
    return count;
  endfunction

  // Buffer-page walks seen by the host against page uses of delivered frames
  function void hit_ratio(output longint unsigned walks, output longint unsigned uses);
    walks = 0;
    uses = 0;
    foreach (env.monitor.read_log[i])
      if (leaf_slot.exists(env.monitor.read_log[i].first_byte() & ~64'h7)) walks++;
    foreach (rings[r]) uses += rings[r].page_uses;
  endfunction

  // Each ring's last writeback must be followed by a message of its vector
  function void check_messages_follow();
    foreach (rings[r]) begin
      hep_driven_ring ring = rings[r];
      hep_ring_model model_ring = ring.tx ? env.model.tx_ring[ring.pair]
                                          : env.model.rx_ring[ring.pair];
      bit [63:0] address = env.model.msix_address[ring.func][model_ring.vector];
      longint last_message = -1;
      if (ring.halted || ring.last_writeback_order < 0 || !model_ring.irq_enable) continue;
      for (int i = env.host.writes.size() - 1; i >= 0; i--)
        if (env.host.writes[i].address == address) begin
          last_message = env.host.writes[i].link_order;
          break;
        end
      hep_check::ok(last_message > ring.last_writeback_order,
                    $sformatf("pair %0d: no MSI-X message after its last writeback %0d",
                              ring.pair, ring.last_writeback_order));
    end
  endfunction

endclass
