// =============================================================================
// hep_parse_model.svh : reference parser of received frames
// =============================================================================

typedef struct {
  parse_status_e status;
  bit [11:0]     vlan;
  flow_key_t     key;
  int            tags;
  int            extension_headers;
} parse_result_t;

class hep_parse_model;

  localparam int WINDOW = 192;

  static function bit [7:0] at(const ref byte unsigned bytes[$], input int offset);
    return (offset < bytes.size()) ? bytes[offset] : 8'h00;
  endfunction

  static function bit [15:0] at16(const ref byte unsigned bytes[$], input int offset);
    return {at(bytes, offset), at(bytes, offset + 1)};
  endfunction

  static function int transport_bytes(bit [7:0] protocol, bit ip_v6);
    if (protocol == 8'd6) return 20;
    if (protocol == 8'd17) return 8;
    if (!ip_v6 && protocol == 8'd1) return 8;
    if (ip_v6 && protocol == 8'd58) return 8;
    return 0;
  endfunction

  static function parse_result_t parse(const ref byte unsigned bytes[$]);
    parse_result_t result;
    int length = bytes.size();
    int offset = 12;
    int l3;
    int l4;
    bit [15:0] ethertype;
    bit [7:0] protocol;
    int header_bytes;

    result.status = PARSE_OK;
    result.vlan = 0;
    result.key = '0;
    result.tags = 0;
    result.extension_headers = 0;

    // Tags
    ethertype = at16(bytes, offset);
    while ((ethertype == 16'h8100 || ethertype == 16'h88A8) && result.tags < 2) begin
      if (result.tags == 0) result.vlan = at16(bytes, offset + 2) & 16'h0FFF;
      result.tags++;
      offset += 4;
      ethertype = at16(bytes, offset);
    end
    l3 = offset + 2;

    // Network header
    if (ethertype == 16'h0800) begin
      bit [3:0] version = at(bytes, l3) >> 4;
      bit [3:0] ihl = at(bytes, l3) & 8'h0F;
      bit [15:0] total = at16(bytes, l3 + 2);
      bit more_fragments = at(bytes, l3 + 6) >> 5;
      bit [12:0] fragment_offset = {at(bytes, l3 + 6), at(bytes, l3 + 7)} & 16'h1FFF;
      if (version != 4 || ihl < 5 || l3 + int'(total) > length) begin
        result.status = PARSE_MALFORMED;
        return result;
      end
      protocol = at(bytes, l3 + 9);
      result.key.ip_v6 = 0;
      result.key.protocol = protocol;
      for (int i = 0; i < 4; i++) begin
        result.key.src_addr[31 - 8*i -: 8] = at(bytes, l3 + 12 + i);
        result.key.dst_addr[31 - 8*i -: 8] = at(bytes, l3 + 16 + i);
      end
      if (more_fragments || fragment_offset != 0) begin
        result.status = PARSE_FRAGMENT;
        return result;
      end
      l4 = l3 + 4 * int'(ihl);
    end else if (ethertype == 16'h86DD) begin
      bit [15:0] payload = at16(bytes, l3 + 4);
      if (l3 + 40 + int'(payload) > length) begin
        result.status = PARSE_MALFORMED;
        return result;
      end
      result.key.ip_v6 = 1;
      for (int i = 0; i < 16; i++) begin
        result.key.src_addr[127 - 8*i -: 8] = at(bytes, l3 + 8 + i);
        result.key.dst_addr[127 - 8*i -: 8] = at(bytes, l3 + 24 + i);
      end
      protocol = at(bytes, l3 + 6);
      l4 = l3 + 40;
      while (protocol inside {8'd0, 8'd43, 8'd60, 8'd44}) begin
        if (protocol == 8'd44) begin
          result.status = PARSE_FRAGMENT;
          return result;
        end
        result.extension_headers++;
        if (result.extension_headers > 2 || l4 + 8 > WINDOW) begin
          result.status = PARSE_BEYOND_WINDOW;
          return result;
        end
        protocol = at(bytes, l4);
        l4 += 8 * (int'(at(bytes, l4 + 1)) + 1);
      end
      result.key.protocol = protocol;
    end else begin
      result.status = PARSE_NON_IP;
      return result;
    end

    // Transport header
    header_bytes = transport_bytes(protocol, result.key.ip_v6);
    if (header_bytes == 0) return result;
    if (l4 + header_bytes > WINDOW) begin
      result.status = PARSE_BEYOND_WINDOW;
      return result;
    end
    if (l4 + header_bytes > length) begin
      result.status = PARSE_MALFORMED;
      return result;
    end
    if (header_bytes == 8 && protocol != 8'd17) begin
      result.key.src_port = {at(bytes, l4), at(bytes, l4 + 1)};
      result.key.dst_port = 16'h0;
    end else begin
      result.key.src_port = at16(bytes, l4);
      result.key.dst_port = at16(bytes, l4 + 2);
    end
    return result;
  endfunction

endclass
