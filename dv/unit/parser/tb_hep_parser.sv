// =============================================================================
// tb_hep_parser.sv : parser frame set against Scapy's expected records
// =============================================================================

module tb_hep_parser
  import hep_pkg::*;
#(
  parameter int PORT_INDEX = 0
);

  // Cycles from the beat that closes the window to the key record
  localparam int LATENCY = 4;
  localparam int WINDOW_BEATS = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  // ===========================================================================
  // Frame cases
  // ===========================================================================

  class frame_case;
    string                 name;
    int                    length;
    key_rec_t              expected;
    logic     [DATA_W-1:0] beats    [$];
  endclass

  class frame_timing;
    rand int unsigned gap_before;
    rand int unsigned beat_gap_percent;
    constraint c_gap {
      gap_before dist {
        0        := 50,
        [1 :  3] := 35,
        [4 : 20] := 15
      };
    }
    constraint c_beat_gap {
      beat_gap_percent dist {
        0        := 60,
        [1 : 40] := 40
      };
    }
  endclass

  frame_case cases[$];

  function automatic void load_cases(string path);
    int    fd;
    string line;
    string name;
    int length, status, vlan_valid, vlan, ip_v6, protocol, src_port, dst_port, beats;
    logic [127:0] src_addr, dst_addr;
    logic      [DATA_W-1:0] beat;
    frame_case              item;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    name = "";
    while (!$feof(
      fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0) continue;
      if (line.substr(0, 0) == "#") begin
        name = line.substr(2, line.len() - 2);
        continue;
      end
      if (line.substr(0, 0) != "F") continue;
      if ($sscanf(
          line,
          "F %d %d %d %d %d %d %d %d %h %h %d",
          length,
          status,
          vlan_valid,
          vlan,
          ip_v6,
          protocol,
          src_port,
          dst_port,
          src_addr,
          dst_addr,
          beats
        ) != 11) begin
        $fatal(1, "bad frame line: %s", line);
      end
      item                       = new();
      item.name                  = name;
      item.length                = length;
      item.expected              = '0;
      item.expected.port         = 1'(PORT_INDEX);
      item.expected.status       = parse_status_e'(status);
      item.expected.vlan_valid   = 1'(vlan_valid);
      item.expected.vlan         = 12'(vlan);
      item.expected.key.ip_v6    = 1'(ip_v6);
      item.expected.key.protocol = 8'(protocol);
      item.expected.key.src_port = 16'(src_port);
      item.expected.key.dst_port = 16'(dst_port);
      item.expected.key.src_addr = src_addr;
      item.expected.key.dst_addr = dst_addr;
      for (int i = 0; i < beats; i++) begin
        if ($fscanf(fd, "%h", beat) != 1) begin
          $fatal(1, "missing beat %0d of %s", i, name);
        end
        item.beats.push_back(beat);
      end
      cases.push_back(item);
    end
    $fclose(fd);
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic       clk;
  logic       rst_n;
  logic       beat_valid;
  axis_beat_t beat;
  logic       sof;
  logic       key_valid;
  key_rec_t   key;

  hep_parser #(
    .PORT_INDEX(PORT_INDEX)
  ) dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .port_parser_beat_valid(beat_valid),
    .port_parser_beat      (beat),
    .port_parser_sof       (sof),
    .parser_cls_key_valid  (key_valid),
    .parser_cls_key        (key)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    key_rec_t record;
    longint   due;
    string    name;
  } pending_t;

  pending_t    pending       [$];
  longint      cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned status_seen   [5];
  int unsigned full_tails;
  int unsigned partial_tails;
  int unsigned resets;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && key_valid) begin
      if (pending.size() == 0) begin
        check(1'b0, $sformatf("key record with none expected: %p", key));
      end else begin
        pending_t head;
        head = pending.pop_front();
        check(cycle == head.due, $sformatf(
              "%s: key at cycle %0d, expected %0d", head.name, cycle, head.due));
        check(key == head.record, $sformatf(
              "%s: key\n  got      %p\n  expected %p", head.name, key, head.record));
        checked++;
        status_seen[key.status]++;
      end
    end
    if (rst_n && pending.size() != 0 && cycle > pending[0].due) begin
      check(1'b0, $sformatf("%s: no key record at cycle %0d", pending[0].name, pending[0].due));
      void'(pending.pop_front());
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================

  int unsigned sequence_number;

  task automatic idle_cycle();
    beat_valid = 1'b0;
    sof        = 1'b0;
    beat       = '0;
    @(negedge clk);
  endtask

  task automatic drive_frame(frame_case item, frame_timing timing);
    int beats;
    int tail;
    beats = (item.length + BEAT_BYTES - 1) / BEAT_BYTES;
    tail  = item.length - (beats - 1) * BEAT_BYTES;
    if (tail == BEAT_BYTES) full_tails++;
    else partial_tails++;
    repeat (timing.gap_before) idle_cycle();
    for (int i = 0; i < beats; i++) begin
      logic [DATA_W-1:0] data;
      while (i != 0 && ($urandom_range(99) < timing.beat_gap_percent)) idle_cycle();
      if (i < item.beats.size()) begin
        data = item.beats[i];
      end else begin
        for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom();
      end
      beat.keep = '1;
      beat.last = (i == beats - 1);
      beat.user = 1'($urandom());
      if (beat.last) begin
        beat.keep = BEAT_BYTES'((65'(1) << tail) - 1);
        // Bytes past the end carry noise the parser must not use
        for (int b = tail; b < BEAT_BYTES; b++) data[8*b+:8] = 8'($urandom());
      end
      beat.data  = data;
      beat_valid = 1'b1;
      sof        = (i == 0);
      if (i == WINDOW_BEATS - 1 || (i < WINDOW_BEATS && beat.last)) begin
        pending_t entry;
        entry.record     = item.expected;
        entry.record.seq = FRAME_SEQ_W'(sequence_number);
        entry.due        = cycle + LATENCY;
        entry.name       = item.name;
        pending.push_back(entry);
        sequence_number++;
      end
      @(negedge clk);
    end
    beat_valid = 1'b0;
    sof        = 1'b0;
  endtask

  // Two beats of a long frame, then reset before its window closes
  task automatic drive_cut_frame(frame_case item);
    repeat (LATENCY + 1) @(negedge clk);
    for (int i = 0; i < WINDOW_BEATS - 1; i++) begin
      beat.data  = item.beats[i];
      beat.keep  = '1;
      beat.last  = 1'b0;
      beat.user  = 1'b0;
      beat_valid = 1'b1;
      sof        = (i == 0);
      @(negedge clk);
    end
    beat_valid = 1'b0;
    sof        = 1'b0;
    apply_reset();
    resets++;
  endtask

  task automatic apply_reset();
    rst_n      = 1'b0;
    beat_valid = 1'b0;
    sof        = 1'b0;
    repeat (3) @(negedge clk);
    pending.delete();
    sequence_number = 0;
    rst_n           = 1'b1;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    automatic frame_timing timing = new();
    automatic int          passes = 3;
    automatic int          order          [$];
    void'($value$plusargs("PASSES=%d", passes));

    errors          = 0;
    checked         = 0;
    cycle           = 0;
    full_tails      = 0;
    partial_tails   = 0;
    resets          = 0;
    sequence_number = 0;
    foreach (status_seen[i]) status_seen[i] = 0;
    beat       = '0;
    beat_valid = 1'b0;
    sof        = 1'b0;
    rst_n      = 1'b0;

    load_cases("dv/tests/cases/parser_frames.txt");
    $display("loaded %0d frames", cases.size());
    @(negedge clk);
    apply_reset();

    for (int pass = 0; pass < passes; pass++) begin
      order.delete();
      foreach (cases[i]) order.push_back(i);
      if (pass != 0) order.shuffle();
      foreach (order[i]) begin
        if (!timing.randomize()) check(1'b0, "randomize failed");
        drive_frame(cases[order[i]], timing);
        // A reset that cuts a frame gives it no record and restarts the sequence
        if (pass != 0 && (i % 200 == 100) && cases[order[i]].beats.size() >= WINDOW_BEATS) begin
          drive_cut_frame(cases[order[i]]);
        end
      end
    end
    repeat (LATENCY + 4) @(negedge clk);
    check(pending.size() == 0, $sformatf("%0d key records missing at the end", pending.size()));

    $display(
      "checked %0d records (ok %0d, beyond window %0d, malformed %0d, fragment %0d, non-IP %0d)",
      checked, status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4]);
    $display("full tails %0d, partial tails %0d, resets inside a frame %0d", full_tails,
             partial_tails, resets);
    if (errors == 0 && checked == passes * cases.size() && full_tails != 0 && partial_tails != 0 &&
        (passes < 2 || resets != 0) &&
        status_seen[0] != 0 && status_seen[1] != 0 && status_seen[2] != 0 && status_seen[3] != 0 &&
        status_seen[4] != 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
