// =============================================================================
// tb_hep_env.sv : self-test of the testbench classes without the design
// =============================================================================

`timescale 1ps / 1ps

module tb_hep_env;
  import hep_pkg::*;
  import hep_env_pkg::*;

  // The simulation hook seeds the state of an instance named dut, so the
  // self-test carries the reset synchronizer under that name
  logic clk = 0;
  logic rst_n = 0;
  logic rst_sync_n;

  hep_reset_sync dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n_o(rst_sync_n),
      .rst_ready_o ()
  );

  // ===========================================================================
  // TLP encodings against hand-assembled headers
  // ===========================================================================

  task automatic check_bytes(hep_tlp tlp, byte unsigned expected[$], string what);
    byte unsigned bytes[$];
    hep_tlp back = new();
    byte unsigned again[$];
    tlp.encode(bytes);
    hep_check::equal(bytes.size(), expected.size(), {what, " size"});
    foreach (expected[i])
      if (i < bytes.size()) hep_check::equal(bytes[i], expected[i], $sformatf("%s byte %0d", what, i));
    hep_check::ok(back.decode(bytes), {what, " decode"});
    back.encode(again);
    hep_check::ok(again == bytes, {what, " encode after decode"});
  endtask

  task automatic tlp_checks();
    byte unsigned payload[$] = '{8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h66};
    byte unsigned dwords[$] = '{8'hEF, 8'hBE, 8'hAD, 8'hDE};
    byte unsigned none[$];
    hep_tlp tlp;

    tlp = hep_tlp::mem_read(64'h1000_0040, 8, 16'h0100, 8'd5);
    check_bytes(tlp, '{8'h00, 8'h00, 8'h00, 8'h02, 8'h01, 8'h00, 8'h05, 8'hFF,
                       8'h10, 8'h00, 8'h00, 8'h40}, "MRd32");

    tlp = hep_tlp::mem_read(64'h0000_0040_0000_0102, 3, 16'h0302, 8'd127);
    check_bytes(tlp, '{8'h20, 8'h00, 8'h00, 8'h02, 8'h03, 8'h02, 8'h7F, 8'h1C,
                       8'h00, 8'h00, 8'h00, 8'h40, 8'h00, 8'h00, 8'h01, 8'h00}, "MRd64 unaligned");
    hep_check::equal(tlp.request_bytes(), 3, "MRd64 byte count");
    hep_check::equal(tlp.first_byte(), 64'h0000_0040_0000_0102, "MRd64 first byte");

    tlp = hep_tlp::mem_write(64'h2000_0002, payload, 16'h0304);
    check_bytes(tlp, '{8'h40, 8'h00, 8'h00, 8'h02, 8'h03, 8'h04, 8'h00, 8'hFC,
                       8'h20, 8'h00, 8'h00, 8'h00,
                       8'h00, 8'h00, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h66}, "MWr32 unaligned");

    tlp = hep_tlp::config_request(1, 0, 16'h0305, 12'h174, 32'hAABBCCDD, 4'hF, 16'h0000, 8'd9);
    check_bytes(tlp, '{8'h44, 8'h00, 8'h00, 8'h01, 8'h00, 8'h00, 8'h09, 8'h0F,
                       8'h03, 8'h05, 8'h01, 8'h74, 8'hDD, 8'hCC, 8'hBB, 8'hAA}, "CfgWr0");

    tlp = hep_tlp::completion(16'h0300, 16'h0000, 8'd9, 3'b000, 12'd4, 7'h0, dwords);
    check_bytes(tlp, '{8'h4A, 8'h00, 8'h00, 8'h01, 8'h03, 8'h00, 8'h00, 8'h04,
                       8'h00, 8'h00, 8'h09, 8'h00, 8'hEF, 8'hBE, 8'hAD, 8'hDE}, "CplD");

    tlp = hep_tlp::completion(16'h0300, 16'h0000, 8'd10, 3'b001, 12'd8, 7'h0, none);
    check_bytes(tlp, '{8'h0A, 8'h00, 8'h00, 8'h00, 8'h03, 8'h00, 8'h20, 8'h08,
                       8'h00, 8'h00, 8'h0A, 8'h00}, "Cpl UR");
    hep_check::ok(tlp.tlp_class() == TLP_CLASS_COMPLETION, "Cpl class");
  endtask

  // ===========================================================================
  // Parser model on built frames
  // ===========================================================================

  task automatic parse_expect(hep_frame frame, parse_status_e status, string what,
                              bit [11:0] vlan = 0);
    parse_result_t result = hep_parse_model::parse(frame.bytes);
    hep_check::equal(result.status, status, {what, " status"});
    hep_check::equal(result.vlan, vlan, {what, " outer VLAN"});
  endtask

  task automatic parser_checks();
    hep_frame frame;
    parse_result_t result;
    int l3;

    frame = hep_frame::udp4(100, 77, 32'h0A00_0001, 32'h0A00_0002, 1000, 2000);
    result = hep_parse_model::parse(frame.bytes);
    hep_check::equal(result.status, PARSE_OK, "UDP status");
    hep_check::equal(result.vlan, 77, "UDP VLAN");
    hep_check::equal(result.key.src_addr, 128'h0A00_0001, "UDP source address");
    hep_check::equal(result.key.dst_port, 2000, "UDP destination port");
    hep_check::equal(result.key.protocol, 17, "UDP protocol");

    frame = hep_frame::tcp6(200, 5, 128'h2001_0DB8_0000_0000_0000_0000_0000_0001, 128'h2, 443, 80);
    result = hep_parse_model::parse(frame.bytes);
    hep_check::equal(result.status, PARSE_OK, "TCP over IPv6 status");
    hep_check::equal(result.key.src_addr[127:112], 16'h2001, "IPv6 source address");
    hep_check::ok(result.key.ip_v6 && result.key.src_port == 443, "IPv6 key");

    // Two tags, ICMP
    frame = new();
    frame.ethernet();
    frame.vlan_tag(12'd300, 16'h88A8);
    frame.vlan_tag(12'd400);
    frame.ethertype(16'h0800);
    l3 = frame.ipv4(8'd1, 1, 2, 3);
    frame.icmp(8'd8, 8'd1);
    frame.finish(90, l3);
    result = hep_parse_model::parse(frame.bytes);
    hep_check::equal(result.status, PARSE_OK, "ICMP status");
    hep_check::equal(result.vlan, 300, "outer of two tags");
    hep_check::equal(result.key.src_port, 16'h0801, "ICMP type and code");

    frame = hep_frame::udp4(100, 1, 1, 2, 3, 4);
    frame.bytes[18] = 8'h44;
    parse_expect(frame, PARSE_MALFORMED, "IHL 4", 1);
    frame = hep_frame::udp4(100, 1, 1, 2, 3, 4);
    frame.put16(20, 16'd200);
    parse_expect(frame, PARSE_MALFORMED, "total length beyond the frame", 1);

    frame = new();
    frame.ethernet();
    frame.ethertype(16'h86DD);
    l3 = frame.ipv6(8'd44, 1, 2);
    frame.ipv6_fragment(8'd17);
    frame.udp(1, 2);
    frame.finish(100, l3, 1);
    parse_expect(frame, PARSE_FRAGMENT, "IPv6 fragment header");

    frame = new();
    frame.ethernet();
    frame.ethertype(16'h86DD);
    l3 = frame.ipv6(8'd0, 1, 2);
    frame.ipv6_extension(8'd60, 8);
    frame.ipv6_extension(8'd6, 8);
    frame.tcp(1, 2);
    frame.finish(300, l3, 1);
    parse_expect(frame, PARSE_BEYOND_WINDOW, "TCP header ending past byte 192");

    frame = new();
    frame.ethernet();
    frame.ethertype(16'h86DD);
    l3 = frame.ipv6(8'd0, 1, 2);
    frame.ipv6_extension(8'd17);
    frame.udp(1, 2);
    frame.finish(60, l3, 1);
    frame.bytes = frame.bytes[0:59];
    frame.put16(l3 + 4, 16'd6);
    parse_expect(frame, PARSE_MALFORMED, "UDP header cut by the frame end");

    frame = new();
    frame.ethernet();
    frame.ethertype(16'h0806);
    frame.finish(60);
    parse_expect(frame, PARSE_NON_IP, "ARP");
  endtask

  // ===========================================================================
  // Page-table walks
  // ===========================================================================

  task automatic walk_expect(hep_page_table tables, bit [63:0] iova, access_e access,
                             xlate_status_e status, bit [63:0] phys, string what,
                             bit page_1g = 1);
    walk_result_t result = hep_page_table::walk(tables.host, tables.root, tables.levels, iova,
                                                access, page_1g);
    hep_check::equal(result.status, status, {what, " status"});
    if (status == XL_OK) hep_check::equal(result.phys, phys, {what, " address"});
  endtask

  task automatic walk_checks();
    hep_host_mem host = new();
    hep_page_table three = new(host, 3);
    hep_page_table two = new(host, 2);
    bit [63:0] page = host.alloc(4096);

    three.map(64'h0000_1234_5000, page, PAGE_4K, 1, 0);
    three.map(64'h0000_4000_0000, 64'h0000_0080_0000_0000, PAGE_1G);
    three.map(64'h0000_0060_0000, 64'h0000_0000_4020_0000, PAGE_2M, 1, 1);
    walk_expect(three, 64'h0000_1234_5678, ACCESS_READ, XL_OK, page + 12'h678, "4 KB read");
    walk_expect(three, 64'h0000_1234_5678, ACCESS_WRITE, XL_PERMISSION, 0, "4 KB write");
    walk_expect(three, 64'h0000_1234_6000, ACCESS_READ, XL_NOT_PRESENT, 0, "unmapped page");
    walk_expect(three, 64'h0000_4ABC_DEF0, ACCESS_WRITE, XL_OK, 64'h0000_0080_0ABC_DEF0, "1 GB");
    walk_expect(three, 64'h0000_4ABC_DEF0, ACCESS_WRITE, XL_NOT_PRESENT, 0, "1 GB, lite", 0);
    walk_expect(three, 64'h0000_007F_FFFF, ACCESS_WRITE, XL_OK, 64'h0000_0000_403F_FFFF, "2 MB");
    walk_expect(three, 64'h0000_8000_0000_0000, ACCESS_READ, XL_OUT_OF_RANGE, 0, "3 levels");
    walk_expect(two, 64'h0000_0000_4000_0000, ACCESS_READ, XL_OUT_OF_RANGE, 0, "2 levels");
    host.inject(three.entry_address(64'h0000_1234_5000, 1, 0), 8, INJECT_POISON);
    walk_expect(three, 64'h0000_1234_5000, ACCESS_READ, XL_READ_ERROR, 0, "poisoned entry");
  endtask

  // ===========================================================================
  // Settling of open RX outcomes, against writebacks and counters made up here
  // ===========================================================================

  localparam bit [63:0] SETTLE_RING   = 64'h1000_0000;
  localparam bit [63:0] SETTLE_BUFFER = 64'h2000_0000;
  localparam int        SETTLE_LENGTH = 2000;
  localparam int        SETTLE_VLAN   = 5;

  hep_host_mem      settle_host;
  hep_ref_model     settle_model;
  hep_scoreboard    settle_board;
  longint unsigned  settle_seen[NUM_FUNC][NUM_COUNTERS];
  longint unsigned  settle_order;
  hep_frame         settle_frames[$];

  // The PF with pairs 0 and 1 on local queues 0 and 1, 16-slot rings, buffers
  // of 2 KB and PB_CAP 16 on port 0. Frames on VLAN 5 of either port go to
  // pair 0, and frames with the flow key of the one in to_pair_1 to pair 1.
  task automatic settle_setup(int posted[2], hep_frame to_pair_1 = null);
    settle_host = new();
    settle_model = new(settle_host);
    settle_board = new(settle_model, settle_host);
    settle_order = 1;
    settle_frames.delete();
    foreach (settle_seen[f, c]) settle_seen[f][c] = 0;
    for (int port = 0; port < NUM_PORTS; port++) settle_board.sinks[port] = new(null, port);
    settle_model.bus_master[0] = 1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      settle_model.instance_valid[port * 4096 + SETTLE_VLAN] = 1;
      settle_model.instance_func[port * 4096 + SETTLE_VLAN] = 0;
    end
    settle_model.default_action[0] = 11'(ACT_DELIVER);
    settle_model.pf_register_write(20'hA0000, 16);
    for (int q = 0; q < 2; q++) begin
      bit [63:0] ring = SETTLE_RING + 64'(q) * 4096;
      settle_model.pf_register_write(20'h24000 + 20'(8 * q), 64'h1_0000 | (q << 8));
      settle_model.queue_register_write(q, 6'h00, ring);
      settle_model.queue_register_write(q, 6'h08, (1 << 8) | 4);
      for (int i = 0; i < posted[q]; i++) begin
        settle_host.write64(ring + 16 * i, SETTLE_BUFFER + 64'(q) * 64'h10_0000 + 64'(i) * 4096);
        settle_host.write64(ring + 16 * i + 8, 2048);
      end
      settle_model.queue_register_write(q, 6'h18, posted[q]);
    end
    if (to_pair_1 != null) begin
      flow_key_t key = hep_parse_model::parse(to_pair_1.bytes).key;
      key.func = 0;
      settle_model.flow_action[$sformatf("%h", key)] = {3'd1, 6'd0, 2'(ACT_DELIVER)};
    end
  endtask

  function automatic hep_frame settle_frame(int id, int port = 0);
    hep_frame frame = hep_frame::udp4(SETTLE_LENGTH, SETTLE_VLAN, 32'h0A00_0001, 32'h0A00_0002,
                                      16'(1000 + id), 16'(2000 + id));
    frame.port = port;
    return frame;
  endfunction

  // Frames reach their port 100 cycles apart
  function automatic void settle_send(hep_frame frame, int port = 0);
    frame.sof_cycle = 100 * (settle_frames.size() + 1);
    settle_frames.push_back(frame);
    void'(settle_model.receive(frame, port));
  endfunction

  // The design writes a frame into descriptor index of pair q, then writes it back
  function automatic void settle_write(int q, int index, hep_frame frame, longint unsigned cycle);
    bit [63:0] slot = SETTLE_RING + 64'(q) * 4096 + 16 * index;
    bit [63:0] buffer = settle_host.read64(slot);
    byte unsigned writeback[$];
    settle_host.record_write(settle_order++, cycle, buffer, 16'h0300, frame.bytes);
    for (int b = 0; b < 8; b++) writeback.push_back(buffer[8*b +: 8]);
    writeback.push_back(8'(frame.length()));
    writeback.push_back(8'(frame.length() >> 8));
    writeback.push_back(DESC_ST_OK);
    writeback.push_back(8'h01);
    repeat (4) writeback.push_back(8'h00);
    settle_host.record_write(settle_order++, cycle + 1, slot, 16'h0300, writeback);
    settle_seen[0][CNT_RX_DELIVERED]++;
  endfunction

  // Settles and checks rings and counters, and returns the failures caught
  function automatic int settle_run(string what, bit expect_fault);
    bit rows[NUM_FUNC];
    int caught;
    foreach (rows[f]) rows[f] = (f == 0);
    hep_check::capture = expect_fault;
    hep_check::caught = 0;
    settle_board.settle_rx(settle_seen, rows);
    settle_board.check_rings();
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      counter_e counter = counter_e'(c);
      hep_check::equal(settle_seen[0][c], settle_model.counters[0][c],
                       $sformatf("%s: counter %s", what, counter.name()));
    end
    caught = hep_check::caught;
    hep_check::capture = 0;
    if (expect_fault) hep_check::ok(caught > 0, {what, ": not caught"});
    $display("settle %s: %0d failures caught", what, caught);
    return caught;
  endfunction

  // Six frames of 8 blocks against 4 descriptors. The third finds two frames
  // of its function in the buffer and overflows its PB_CAP of 16, and the
  // sixth finds the ring empty.
  task automatic settle_legal_drops(string what, int overflow_count, int delivered_extra);
    int posted[2] = '{4, 0};
    settle_setup(posted);
    for (int i = 0; i < 6; i++) settle_send(settle_frame(i));
    settle_write(0, 0, settle_frames[0], 10000);
    settle_write(0, 1, settle_frames[1], 10010);
    settle_write(0, 2, settle_frames[3], 10020);
    settle_write(0, 3, settle_frames[4], 10030);
    settle_seen[0][CNT_DROP_OVERFLOW] = overflow_count;
    settle_seen[0][CNT_DROP_NO_DESC] = 1;
    settle_seen[0][CNT_RX_DELIVERED] += delivered_extra;
    void'(settle_run(what, overflow_count != 1 || delivered_extra != 0));
  endtask

  task automatic settle_checks();
    int posted[2] = '{4, 0};
    hep_frame to_pair_1;

    settle_legal_drops("overflow and no descriptor", 1, 0);
    settle_legal_drops("overflow counter one high", 2, 0);
    settle_legal_drops("delivered counter one high", 1, 1);

    // Either port may be taken first
    settle_setup(posted);
    settle_send(settle_frame(0, 0), 0);
    settle_send(settle_frame(1, 1), 1);
    settle_write(0, 0, settle_frames[1], 5000);
    settle_write(0, 1, settle_frames[0], 5010);
    void'(settle_run("ports in either order", 0));

    settle_setup(posted);
    settle_send(settle_frame(0));
    settle_send(settle_frame(1));
    settle_write(0, 0, settle_frames[1], 5000);
    settle_write(0, 1, settle_frames[0], 5010);
    void'(settle_run("one port out of arrival order", 1));

    settle_setup(posted);
    settle_send(settle_frame(0));
    settle_send(settle_frame(1));
    settle_write(0, 0, settle_frames[0], 5000);
    settle_write(0, 1, settle_frames[0], 5010);
    settle_write(0, 2, settle_frames[1], 5020);
    void'(settle_run("frame delivered twice", 1));

    posted = '{4, 4};
    to_pair_1 = settle_frame(9);
    settle_setup(posted, to_pair_1);
    settle_send(settle_frame(0));
    settle_send(to_pair_1);
    settle_write(0, 0, settle_frames[0], 5000);
    settle_write(0, 1, to_pair_1, 5010);
    void'(settle_run("frame delivered to the wrong ring", 1));

    // Forwarded frames: one missing behind 248 blocks of frames still held,
    // then one missing with the buffer empty
    settle_setup(posted);
    settle_model.default_action[0] = 11'(ACT_FORWARD);
    for (int i = 0; i < 33; i++) settle_send(settle_frame(i));
    for (int i = 0; i < 32; i++) begin
      hep_frame out = settle_frames[i].copy();
      out.done_cycle = 20000;
      settle_board.sinks[1].received.push_back(out);
    end
    settle_seen[0][CNT_RX_FORWARDED] = 32;
    settle_seen[0][CNT_DROP_OVERFLOW] = 1;
    void'(settle_run("forwarded frame overflowed", 0));

    settle_setup(posted);
    settle_model.default_action[0] = 11'(ACT_FORWARD);
    settle_send(settle_frame(0));
    settle_seen[0][CNT_DROP_OVERFLOW] = 1;
    void'(settle_run("forwarded frame missing with room", 1));

    // With one frame of 8 blocks ahead, neither drop reason is allowed
    posted = '{4, 0};
    settle_setup(posted);
    settle_send(settle_frame(0));
    settle_send(settle_frame(1));
    settle_write(0, 0, settle_frames[0], 5000);
    settle_seen[0][CNT_DROP_NO_DESC] = 1;
    void'(settle_run("drop under no descriptor with descriptors posted", 1));
  endtask

  initial begin
    tlp_checks();
    parser_checks();
    walk_checks();
    settle_checks();
    hep_check::close("env_selftest");
    $finish;
  end

endmodule
