// =============================================================================
// hep_mac_bfm.svh : MAC receive drivers and transmit sinks
// =============================================================================

typedef enum int {
  MAC_PACE_LINE_RATE,
  MAC_PACE_BACK_TO_BACK,
  MAC_PACE_GAP
} mac_pace_e;

// =============================================================================
// RX: frames into the block, paced at 100 GbE
// =============================================================================

class hep_mac_rx_driver;

  // 12.5 GB/s at 450 MHz is 250/9 bytes a cycle, so time is kept in ninths of
  // a byte. A frame costs its length, the 4-byte FCS and 20 bytes of preamble
  // and inter-frame gap.
  localparam int NINTHS_PER_CYCLE = 250;
  localparam int WIRE_OVERHEAD    = 24;

  hep_vif_t          vif;
  int                port;
  mac_pace_e         pace = MAC_PACE_LINE_RATE;
  int                gap_cycles = 4;
  hep_frame          queue[$];
  hep_frame          sent[$];
  mailbox #(hep_frame) started = new();
  hep_frame          current;
  int                beat_index;
  longint unsigned   next_start;
  int                idle;
  longint unsigned   frames_sent = 0;

  function new(hep_vif_t vif, int port);
    this.vif = vif;
    this.port = port;
  endfunction

  function void send(hep_frame frame);
    frame.port = port;
    queue.push_back(frame);
  endfunction

  function bit busy();
    return current != null || queue.size() > 0;
  endfunction

  function void drive_idle();
    vif.mac_rx_tvalid[port] = 0;
    vif.mac_rx_tlast[port]  = 0;
    vif.mac_rx_tuser[port]  = 0;
    vif.mac_rx_tkeep[port]  = 0;
    vif.mac_rx_tdata[port]  = '0;
  endfunction

  function bit may_start(hep_frame frame);
    longint unsigned now = vif.cycle * NINTHS_PER_CYCLE;
    if (vif.cycle < frame.not_before) return 0;
    case (pace)
      MAC_PACE_BACK_TO_BACK: return 1;
      MAC_PACE_GAP:          return idle >= gap_cycles;
      default:               return now >= next_start;
    endcase
  endfunction

  task run();
    drive_idle();
    next_start = 0;
    forever begin
      @(negedge vif.clk);
      if (current == null && queue.size() > 0 && may_start(queue[0])) begin
        longint unsigned now = vif.cycle * NINTHS_PER_CYCLE;
        current = queue.pop_front();
        beat_index = 0;
        current.sof_cycle = vif.cycle;
        // Starts fall on whole cycles. A lag of less than a cycle is kept, so
        // that back-to-back frames average exactly the line rate.
        if (next_start + NINTHS_PER_CYCLE <= now) next_start = now;
        next_start += 9 * (current.length() + WIRE_OVERHEAD);
        void'(started.try_put(current));
      end
      if (current == null) begin
        idle++;
        drive_idle();
        continue;
      end
      idle = 0;
      begin
        int beats = (current.length() + BEAT_BYTES - 1) / BEAT_BYTES;
        bit last = beat_index == beats - 1;
        logic [DATA_W-1:0] data = '0;
        logic [BEAT_BYTES-1:0] keep = '0;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          int index = beat_index * BEAT_BYTES + i;
          if (index < current.length()) begin
            data[8*i +: 8] = current.bytes[index];
            keep[i] = 1;
          end
        end
        vif.mac_rx_tdata[port]  = data;
        vif.mac_rx_tkeep[port]  = keep;
        vif.mac_rx_tvalid[port] = 1;
        vif.mac_rx_tlast[port]  = last;
        vif.mac_rx_tuser[port]  = {last && current.error, beat_index == 0};
        beat_index++;
        if (last) begin
          sent.push_back(current);
          frames_sent++;
          current = null;
        end
      end
    end
  endtask

endclass

// =============================================================================
// TX: frames out of the block, with random tready
// =============================================================================

class hep_mac_tx_sink;

  hep_vif_t          vif;
  int                port;
  int                ready_percent = 100;
  hep_frame          received[$];
  mailbox #(hep_frame) arrivals = new();
  byte unsigned      bytes[$];
  bit                in_frame;
  int                frame_gaps;
  longint unsigned   first_cycle;
  longint unsigned   stall_cycles = 0;

  // At line rate the sink takes beats at no more than 12.5 GB/s with 20 bytes
  // of preamble and gap a frame, kept in ninths of a byte as on RX
  bit                line_rate = 0;
  int                budget = 0;

  // Preamble and gap counted a frame at line rate. Frames leave without FCS,
  // so 24 gives the wire rate of a MAC that adds it.
  int                gap_bytes = 20;

  // A MAC underruns on an idle cycle inside a frame, so every one is an error
  bit                check_gaps = 1;
  longint unsigned   gap_cycles_total = 0;

  function new(hep_vif_t vif, int port);
    this.vif = vif;
    this.port = port;
  endfunction

  task run();
    vif.mac_tx_tready[port] = 0;
    forever begin
      logic valid;
      bit ready;
      @(negedge vif.clk);
      valid = vif.mac_tx_tvalid[port];
      budget = (budget + 250 > 250) ? 250 : budget + 250;
      ready = line_rate ? (ready_percent > 0 && budget > 0) : ($urandom_range(99) < ready_percent);
      vif.mac_tx_tready[port] = ready;
      if (vif.rst_n !== 1'b1) begin
        in_frame = 0;
        continue;
      end
      if (valid === 1'b1 && !ready) stall_cycles++;
      if (in_frame && valid !== 1'b1) begin
        frame_gaps++;
        gap_cycles_total++;
        if (check_gaps)
          hep_check::fail($sformatf("mac%0d_tx_tvalid low inside a frame at cycle %0d, %0d beats in",
                                    port, vif.cycle, bytes.size() / BEAT_BYTES));
      end
      if (valid === 1'b1)
        hep_check::ok(vif.mac_tx_tuser[port] === 1'b0,
                      $sformatf("mac%0d_tx_tuser asserted", port));
      if (valid === 1'b1 && ready) beat();
    end
  endtask

  function void beat();
    logic [BEAT_BYTES-1:0] keep = vif.mac_tx_tkeep[port];
    bit last = vif.mac_tx_tlast[port];
    int count = 0;
    if (!in_frame) begin
      bytes.delete();
      frame_gaps = 0;
      in_frame = 1;
      first_cycle = vif.cycle;
    end
    while (count < BEAT_BYTES && keep[count]) count++;
    hep_check::ok(last ? (count > 0 && (keep >> count) == 0) : (keep == '1),
                  $sformatf("mac%0d_tx_tkeep %h not contiguous from bit 0", port, keep));
    for (int i = 0; i < count; i++) bytes.push_back(vif.mac_tx_tdata[port][8*i +: 8]);
    budget -= 9 * (count + (last ? gap_bytes : 0));
    if (last) begin
      hep_frame frame = new();
      frame.bytes = bytes;
      frame.port = port;
      frame.sof_cycle = first_cycle;
      frame.done_cycle = vif.cycle;
      frame.gap_cycles = frame_gaps;
      received.push_back(frame);
      void'(arrivals.try_put(frame));
      in_frame = 0;
    end
  endfunction

endclass
