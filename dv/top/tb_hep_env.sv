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

  initial begin
    tlp_checks();
    parser_checks();
    walk_checks();
    hep_check::close("env_selftest");
    $finish;
  end

endmodule
