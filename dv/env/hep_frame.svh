// =============================================================================
// hep_frame.svh : Ethernet frame builder for the MAC models
// =============================================================================

class hep_frame;

  byte unsigned    bytes[$];
  bit              error;
  int              port;
  int              id;

  // Earliest cycle of the start of frame, and cycles set by the MAC models
  longint unsigned not_before;
  longint unsigned sof_cycle;
  longint unsigned done_cycle;

  // Idle cycles inside the frame as a MAC TX sink saw it
  int              gap_cycles;

  static int       next_id = 1;

  function new();
    id = next_id++;
  endfunction

  function hep_frame copy();
    hep_frame other = new();
    other.bytes = bytes;
    other.error = error;
    other.port  = port;
    return other;
  endfunction

  function int length();
    return bytes.size();
  endfunction

  // ===========================================================================
  // Field writers
  // ===========================================================================

  function void put16(int offset, bit [15:0] value);
    bytes[offset]     = value[15:8];
    bytes[offset + 1] = value[7:0];
  endfunction

  function void put32(int offset, bit [31:0] value);
    for (int i = 0; i < 4; i++) bytes[offset + i] = value[31 - 8*i -: 8];
  endfunction

  function bit [15:0] get16(int offset);
    return {bytes[offset], bytes[offset + 1]};
  endfunction

  function void append(int count, byte unsigned value = 0);
    repeat (count) bytes.push_back(value);
  endfunction

  // ===========================================================================
  // Headers
  // ===========================================================================

  function void ethernet(bit [47:0] destination = 48'h02_00_00_00_00_01,
                         bit [47:0] source = 48'h02_00_00_00_00_02);
    bytes.delete();
    for (int i = 5; i >= 0; i--) bytes.push_back(destination[8*i +: 8]);
    for (int i = 5; i >= 0; i--) bytes.push_back(source[8*i +: 8]);
  endfunction

  function void vlan_tag(bit [11:0] vid, bit [15:0] tpid = 16'h8100);
    append(4);
    put16(bytes.size() - 4, tpid);
    put16(bytes.size() - 2, {4'h0, vid});
  endfunction

  function void ethertype(bit [15:0] value);
    append(2);
    put16(bytes.size() - 2, value);
  endfunction

  // IPv4 header with options of option_words 32-bit words, total length set later
  function int ipv4(bit [7:0] protocol, bit [31:0] source, bit [31:0] destination,
                    int option_words = 0, bit more_fragments = 0, bit [12:0] fragment_offset = 0);
    int start = bytes.size();
    append(20 + 4 * option_words);
    bytes[start] = {4'd4, 4'(5 + option_words)};
    bytes[start + 6] = {2'b00, more_fragments, fragment_offset[12:8]};
    bytes[start + 7] = fragment_offset[7:0];
    bytes[start + 8] = 8'd64;
    bytes[start + 9] = protocol;
    put32(start + 12, source);
    put32(start + 16, destination);
    for (int i = 0; i < 4 * option_words; i++) bytes[start + 20 + i] = 8'h01;
    return start;
  endfunction

  function int ipv6(bit [7:0] next_header, bit [127:0] source, bit [127:0] destination);
    int start = bytes.size();
    append(40);
    bytes[start] = 8'h60;
    bytes[start + 6] = next_header;
    bytes[start + 7] = 8'd64;
    for (int i = 0; i < 16; i++) begin
      bytes[start + 8 + i]  = source[127 - 8*i -: 8];
      bytes[start + 24 + i] = destination[127 - 8*i -: 8];
    end
    return start;
  endfunction

  // Hop-by-hop, routing or destination options header of 8 * (1 + extra) bytes
  function void ipv6_extension(bit [7:0] next_header, int extra = 0);
    int start = bytes.size();
    append(8 * (1 + extra));
    bytes[start] = next_header;
    bytes[start + 1] = extra[7:0];
  endfunction

  function void ipv6_fragment(bit [7:0] next_header, bit [12:0] offset = 0, bit more = 1);
    int start = bytes.size();
    append(8);
    bytes[start] = next_header;
    bytes[start + 2] = offset[12:5];
    bytes[start + 3] = {offset[4:0], 2'b00, more};
  endfunction

  function void tcp(bit [15:0] source_port, bit [15:0] destination_port);
    int start = bytes.size();
    append(20);
    put16(start, source_port);
    put16(start + 2, destination_port);
    bytes[start + 12] = 8'h50;
    bytes[start + 13] = 8'h10;
  endfunction

  function void udp(bit [15:0] source_port, bit [15:0] destination_port);
    int start = bytes.size();
    append(8);
    put16(start, source_port);
    put16(start + 2, destination_port);
  endfunction

  function void icmp(bit [7:0] kind, bit [7:0] code);
    int start = bytes.size();
    append(8);
    bytes[start] = kind;
    bytes[start + 1] = code;
  endfunction

  // Pads with a counting pattern to length and fixes the IP length fields
  function void finish(int length, int l3_start = -1, bit ip_v6 = 0);
    int pattern = id;
    while (bytes.size() < length) bytes.push_back(8'(pattern++));
    if (bytes.size() > length) bytes = bytes[0:length-1];
    if (l3_start >= 0) begin
      if (ip_v6) put16(l3_start + 4, 16'(length - l3_start - 40));
      else put16(l3_start + 2, 16'(length - l3_start));
    end
  endfunction

  // ===========================================================================
  // Common frames
  // ===========================================================================

  static function hep_frame udp4(int length, bit [11:0] vlan, bit [31:0] source,
                                 bit [31:0] destination, bit [15:0] source_port,
                                 bit [15:0] destination_port, bit with_tag = 1);
    hep_frame frame = new();
    int l3;
    frame.ethernet();
    if (with_tag) frame.vlan_tag(vlan);
    frame.ethertype(16'h0800);
    l3 = frame.ipv4(8'd17, source, destination);
    frame.udp(source_port, destination_port);
    frame.finish(length, l3);
    return frame;
  endfunction

  static function hep_frame tcp6(int length, bit [11:0] vlan, bit [127:0] source,
                                 bit [127:0] destination, bit [15:0] source_port,
                                 bit [15:0] destination_port);
    hep_frame frame = new();
    int l3;
    frame.ethernet();
    frame.vlan_tag(vlan);
    frame.ethertype(16'h86DD);
    l3 = frame.ipv6(8'd6, source, destination);
    frame.tcp(source_port, destination_port);
    frame.finish(length, l3, 1);
    return frame;
  endfunction

  function string describe();
    return $sformatf("frame %0d port %0d len %0d%s", id, port, bytes.size(),
                     error ? " err" : "");
  endfunction

  function bit same_bytes(const ref byte unsigned other[$]);
    if (other.size() != bytes.size()) return 0;
    foreach (bytes[i]) if (bytes[i] != other[i]) return 0;
    return 1;
  endfunction

endclass
