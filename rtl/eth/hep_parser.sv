// =============================================================================
// hep_parser.sv : header parse and flow key extraction
// =============================================================================

module hep_parser
  import hep_pkg::*;
#(
  parameter int PORT_INDEX = 0
) (
  input  logic       clk,
  input  logic       rst_n,
  input  logic       port_parser_beat_valid,
  input  axis_beat_t port_parser_beat,
  input  logic       port_parser_sof,
  output logic       parser_cls_key_valid,
  output key_rec_t   parser_cls_key
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Cycles from the beat that closes the window to the key record
  localparam int PARSE_LATENCY = 4;

  localparam int WINDOW_BEATS = PARSE_WINDOW_BYTES / BEAT_BYTES;
  localparam int WINDOW_W = PARSE_WINDOW_BYTES * 8;
  localparam int MAC_BITS = 12 * 8;
  localparam int L3_BASE = 14;
  localparam int L3_BYTES = PARSE_WINDOW_BYTES - L3_BASE;
  localparam int L3_PAD_BYTES = L3_BYTES + 8;
  localparam int L3_PAD_W = L3_PAD_BYTES * 8;
  localparam int IPV6_HDR_BYTES = 40;
  localparam int EXT3_MIN = IPV6_HDR_BYTES + 16;
  localparam int TAIL_BYTES = L3_PAD_BYTES - EXT3_MIN;
  localparam int TAIL_W = TAIL_BYTES * 8;
  localparam int OFFSET_W = 13;
  localparam int LIMIT_W = 8;
  localparam int BEAT_INDEX_W = 2;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;

  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_ICMPV6 = 8'd58;
  localparam logic [7:0] NH_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] NH_ROUTING = 8'd43;
  localparam logic [7:0] NH_FRAGMENT = 8'd44;
  localparam logic [7:0] NH_DEST_OPTS = 8'd60;

  typedef enum logic [1:0] {
    CHAIN_TRANSPORT = 2'd0,
    CHAIN_FRAGMENT  = 2'd1,
    CHAIN_CUT       = 2'd2,
    CHAIN_BEYOND    = 2'd3
  } chain_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [15:0] field16(logic [15:0] word);
    return {word[7:0], word[15:8]};
  endfunction

  function automatic logic [31:0] swap32(logic [31:0] word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  function automatic logic [127:0] swap128(logic [127:0] word);
    logic [127:0] result;
    for (int i = 0; i < 16; i++) begin
      result[8*(15-i)+:8] = word[8*i+:8];
    end
    return result;
  endfunction

  function automatic logic is_extension(logic [7:0] next_header);
    return (next_header == NH_HOP_BY_HOP) || (next_header == NH_ROUTING) ||
        (next_header == NH_DEST_OPTS);
  endfunction

  function automatic logic is_tpid(logic [15:0] value);
    return (value == TPID_CTAG) || (value == TPID_STAG);
  endfunction

  // ===========================================================================
  // Window capture
  // ===========================================================================

  logic                     in_frame_q;
  logic [ BEAT_INDEX_W-1:0] beat_index_q;
  logic [ BEAT_INDEX_W-1:0] beat_index;
  logic                     beat_take;
  logic                     window_close;
  logic [DATA_W-1:MAC_BITS] slot0_q;
  logic [       DATA_W-1:0] slot1_q;
  logic [  FRAME_SEQ_W-1:0] frame_seq_q;

  assign beat_take = port_parser_beat_valid && (port_parser_sof || in_frame_q);
  assign beat_index = port_parser_sof ? '0 : beat_index_q;
  assign window_close = beat_take && (beat_index != 2'd3) &&
      ((beat_index == 2'(WINDOW_BEATS - 1)) || port_parser_beat.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      beat_index_q <= '0;
    end else if (beat_take) begin
      in_frame_q   <= !port_parser_beat.last;
      beat_index_q <= (beat_index == 2'd3) ? beat_index : beat_index + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && (beat_index == 2'd0)) begin
      slot0_q <= port_parser_beat.data[DATA_W-1:MAC_BITS];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && (beat_index == 2'd1)) begin
      slot1_q <= port_parser_beat.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_seq_q <= '0;
    end else if (window_close) begin
      frame_seq_q <= frame_seq_q + 1'b1;
    end
  end

  // ===========================================================================
  // Close cycle: window, length and tags
  // ===========================================================================

  logic [WINDOW_W-1:MAC_BITS] window;
  logic [                6:0] tail_bytes;
  logic [                7:0] window_bytes;
  logic [               15:0] type_12;
  logic [               15:0] type_16;
  logic [               15:0] type_20;
  logic                       outer_tag;
  logic                       inner_tag;
  logic [       L3_PAD_W-1:0] l3_window;
  logic [        LIMIT_W-1:0] l3_limit;

  assign window[DATA_W-1:MAC_BITS] = (beat_index == 2'd0) ?
      port_parser_beat.data[DATA_W-1:MAC_BITS] : slot0_q;
  assign window[DATA_W+:DATA_W] = (beat_index == 2'd1) ? port_parser_beat.data : slot1_q;
  assign window[2*DATA_W+:DATA_W] = port_parser_beat.data;

  // Keep is contiguous from bit 0 in the last beat, so its count is the
  // position of its top edge, taken by an AND-OR over the one-hot edge
  logic [  BEAT_BYTES:0] keep_padded;
  logic [BEAT_BYTES-1:0] keep_edge;
  logic [           6:0] keep_count;

  assign keep_padded = {1'b0, port_parser_beat.keep};

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      keep_edge[i] = keep_padded[i] && !keep_padded[i+1];
      keep_count   = keep_count | (7'(i + 1) & {7{keep_edge[i]}});
    end
  end

  assign tail_bytes   = port_parser_beat.last ? keep_count : 7'(BEAT_BYTES);

  assign window_bytes = {beat_index[0+:BEAT_INDEX_W], 6'b0} + {1'b0, tail_bytes};

  assign type_12      = {window[12*8+:8], window[13*8+:8]};
  assign type_16      = {window[16*8+:8], window[17*8+:8]};
  assign type_20      = {window[20*8+:8], window[21*8+:8]};

  // The tags lie in the first beat. They are tested on the beat and on its
  // stored copy at once, so that the start flag selects only the result.
  logic beat_outer_tag;
  logic beat_inner_tag;
  logic slot_outer_tag;
  logic slot_inner_tag;

  assign beat_outer_tag = is_tpid(field16(port_parser_beat.data[12*8+:16]));
  assign beat_inner_tag = beat_outer_tag && is_tpid(field16(port_parser_beat.data[16*8+:16]));
  assign slot_outer_tag = is_tpid(field16(slot0_q[12*8+:16]));
  assign slot_inner_tag = slot_outer_tag && is_tpid(field16(slot0_q[16*8+:16]));
  assign outer_tag      = (beat_index == 2'd0) ? beat_outer_tag : slot_outer_tag;
  assign inner_tag      = (beat_index == 2'd0) ? beat_inner_tag : slot_inner_tag;

  // Three fixed alignments of the L3 header, padded with zero bytes
  always_comb begin
    l3_window = '0;
    if (inner_tag) begin
      l3_window[0+:(PARSE_WINDOW_BYTES-22)*8] = window[22*8+:(PARSE_WINDOW_BYTES-22)*8];
    end else if (outer_tag) begin
      l3_window[0+:(PARSE_WINDOW_BYTES-18)*8] = window[18*8+:(PARSE_WINDOW_BYTES-18)*8];
    end else begin
      l3_window[0+:L3_BYTES*8] = window[L3_BASE*8+:L3_BYTES*8];
    end
  end

  // The limit is formed for each tag depth at once, ahead of the tag compares
  function automatic logic [LIMIT_W-1:0] limit_from(logic [7:0] bytes, logic [4:0] offset);
    return (bytes > {3'b0, offset}) ? bytes - {3'b0, offset} : '0;
  endfunction

  assign l3_limit = inner_tag ? limit_from(
    window_bytes, 5'd22
  ) : outer_tag ? limit_from(
    window_bytes, 5'd18
  ) : limit_from(
    window_bytes, 5'd14
  );

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================

  logic [PARSE_LATENCY-1:0] valid_pipe_q;
  logic                     valid_s1;
  logic                     valid_s2;
  logic                     valid_s3;
  logic [  FRAME_SEQ_W-1:0] seq_s1;
  logic                     ended_s1;
  logic [      LIMIT_W-1:0] limit_s1;
  logic                     vlan_valid_s1;
  logic [             11:0] vlan_s1;
  logic [             15:0] ethertype_s1;
  logic [     L3_PAD_W-1:0] l3_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[PARSE_LATENCY-2:0], window_close};
    end
  end

  assign valid_s1             = valid_pipe_q[0];
  assign valid_s2             = valid_pipe_q[1];
  assign valid_s3             = valid_pipe_q[2];
  assign parser_cls_key_valid = valid_pipe_q[PARSE_LATENCY-1];

  // The beat's user bit carries nothing for the parse
  logic unused_user;
  assign unused_user = port_parser_beat.user;

  always_ff @(posedge clk) begin
    if (window_close) begin
      seq_s1        <= frame_seq_q;
      ended_s1      <= port_parser_beat.last;
      limit_s1      <= l3_limit;
      vlan_valid_s1 <= outer_tag;
      vlan_s1       <= outer_tag ? {window[14*8+:4], window[15*8+:8]} : '0;
      ethertype_s1  <= inner_tag ? type_20 : outer_tag ? type_16 : type_12;
      l3_s1         <= l3_window;
    end
  end

  // ===========================================================================
  // Stage 2: IP header fields
  // ===========================================================================

  function automatic logic [7:0] l3_byte(logic [L3_PAD_W-1:0] l3, int index);
    return l3[8*index+:8];
  endfunction

  logic [         3:0] ip4_version;
  logic [         3:0] ip4_ihl;
  logic [        15:0] ip4_total;
  logic                ip4_more_fragments;
  logic [        12:0] ip4_fragment_offset;
  logic [        31:0] ip4_transport_word;
  logic [        15:0] ip6_payload;
  logic [        16:0] ip6_end;
  logic [         7:0] ip6_ext1_next;
  logic [         7:0] ip6_ext1_length;
  logic [OFFSET_W-1:0] ip6_ext2_offset;
  logic [        31:0] ip6_ext2_word;
  logic                is_ipv4;
  logic                is_ipv6;
  logic                ip4_header_bad;
  logic                ip4_cut;
  logic                ip4_total_bad;
  logic                ip6_cut;
  logic                ip6_payload_bad;

  assign is_ipv4             = (ethertype_s1 == ETHERTYPE_IPV4);
  assign is_ipv6             = (ethertype_s1 == ETHERTYPE_IPV6);

  assign ip4_version         = l3_byte(l3_s1, 0) [7:4];
  assign ip4_ihl             = l3_byte(l3_s1, 0) [3:0];
  assign ip4_total           = {l3_byte(l3_s1, 2), l3_byte(l3_s1, 3)};
  assign ip4_more_fragments  = l3_byte(l3_s1, 6) [5];
  assign ip4_fragment_offset = {l3_byte(l3_s1, 6) [4:0], l3_byte(l3_s1, 7)};
  assign ip4_transport_word  = l3_s1[32*ip4_ihl+:32];

  assign ip4_header_bad      = (ip4_version != 4'd4) || (ip4_ihl < 4'd5);
  assign ip4_cut             = ({2'b0, ip4_ihl, 2'b0} > limit_s1);
  assign ip4_total_bad       = ended_s1 && (ip4_total > {8'b0, limit_s1});

  assign ip6_payload         = {l3_byte(l3_s1, 4), l3_byte(l3_s1, 5)};
  assign ip6_end             = {1'b0, ip6_payload} + 17'(IPV6_HDR_BYTES);
  assign ip6_ext1_next       = l3_byte(l3_s1, IPV6_HDR_BYTES);
  assign ip6_ext1_length     = l3_byte(l3_s1, IPV6_HDR_BYTES + 1);
  assign ip6_ext2_offset     = OFFSET_W'(IPV6_HDR_BYTES + 8) + {2'b0, ip6_ext1_length, 3'b0};
  assign ip6_cut             = (limit_s1 < LIMIT_W'(IPV6_HDR_BYTES));
  assign ip6_payload_bad     = ended_s1 && (ip6_end > {9'b0, limit_s1});

  // Second header starts 48 to 176 bytes into L3 when it lies in the window.
  // Each length has its own constant slice, so no read can pass the window.
  localparam int EXT_LENGTH_MAX = 16;
  localparam int EXT_LENGTH_W = $clog2(EXT_LENGTH_MAX + 1);

  logic [2**EXT_LENGTH_W-1:0][31:0] ip6_ext2_words;

  always_comb begin
    for (int length = 0; length < 2 ** EXT_LENGTH_W; length++) begin
      if (length <= EXT_LENGTH_MAX) begin
        ip6_ext2_words[length] = l3_s1[8*(IPV6_HDR_BYTES+8)+64*length+:32];
      end else begin
        ip6_ext2_words[length] = '0;
      end
    end
  end

  assign ip6_ext2_word = (ip6_ext1_length < 8'(2 ** EXT_LENGTH_W)) ?
      ip6_ext2_words[ip6_ext1_length[EXT_LENGTH_W-1:0]] : '0;

  logic [FRAME_SEQ_W-1:0] seq_s2;
  logic                   ended_s2;
  logic [    LIMIT_W-1:0] limit_s2;
  logic                   vlan_valid_s2;
  logic [           11:0] vlan_s2;
  logic                   ipv4_s2;
  logic                   ipv6_s2;
  logic                   early_malformed_s2;
  logic                   ip4_fragment_s2;
  logic [            5:0] ip4_transport_offset_s2;
  logic [            7:0] ip4_protocol_s2;
  logic [           31:0] ip4_transport_word_s2;
  logic [            7:0] ip6_next_s2;
  logic [            7:0] ip6_ext1_next_s2;
  logic [   OFFSET_W-1:0] ip6_ext2_offset_s2;
  logic [           31:0] ip6_word40_s2;
  logic [           31:0] ip6_ext2_word_s2;
  logic [          127:0] src_addr_s2;
  logic [          127:0] dst_addr_s2;
  logic [     TAIL_W-1:0] tail_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      seq_s2 <= seq_s1;
      ended_s2 <= ended_s1;
      limit_s2 <= limit_s1;
      vlan_valid_s2 <= vlan_valid_s1;
      vlan_s2 <= vlan_s1;
      ipv4_s2 <= is_ipv4;
      ipv6_s2 <= is_ipv6;
      early_malformed_s2      <= is_ipv4 ? (ip4_header_bad || ip4_cut || ip4_total_bad) :
          (ip6_cut || ip6_payload_bad);
      ip4_fragment_s2 <= ip4_more_fragments || (ip4_fragment_offset != '0);
      ip4_transport_offset_s2 <= {ip4_ihl, 2'b0};
      ip4_protocol_s2 <= l3_byte(l3_s1, 9);
      ip4_transport_word_s2 <= ip4_transport_word;
      ip6_next_s2 <= l3_byte(l3_s1, 6);
      ip6_ext1_next_s2 <= ip6_ext1_next;
      ip6_ext2_offset_s2 <= ip6_ext2_offset;
      ip6_word40_s2 <= l3_s1[8*IPV6_HDR_BYTES+:32];
      ip6_ext2_word_s2 <= ip6_ext2_word;
      src_addr_s2 <= is_ipv4 ? {96'b0, swap32(l3_s1[8*12+:32])} : swap128(l3_s1[8*8+:128]);
      dst_addr_s2 <= is_ipv4 ? {96'b0, swap32(l3_s1[8*16+:32])} : swap128(l3_s1[8*24+:128]);
      tail_s2 <= l3_s1[8*EXT3_MIN+:TAIL_W];
    end
  end

  // ===========================================================================
  // Stage 3: IPv6 extension chain and transport position
  // ===========================================================================

  logic   [         7:0] ip6_ext2_next;
  logic   [         7:0] ip6_ext2_length;
  logic   [OFFSET_W-1:0] ip6_ext3_offset;
  logic   [        31:0] ip6_ext3_word;
  logic   [         3:0] ip6_ext3_slot;
  chain_e                chain;
  logic   [         7:0] transport_protocol;
  logic   [OFFSET_W-1:0] transport_offset;
  logic   [        31:0] transport_word;

  assign ip6_ext2_next   = ip6_ext2_word_s2[7:0];
  assign ip6_ext2_length = ip6_ext2_word_s2[15:8];
  assign ip6_ext3_offset = ip6_ext2_offset_s2 + {2'b0, ip6_ext2_length, 3'b0} + OFFSET_W'(8);
  assign ip6_ext3_slot   = 4'(ip6_ext3_offset[OFFSET_W-1:3] - 10'(EXT3_MIN / 8));

  always_comb begin
    ip6_ext3_word = '0;
    if (ip6_ext3_offset <= OFFSET_W'(L3_PAD_BYTES - 8)) begin
      ip6_ext3_word = tail_s2[64*ip6_ext3_slot+:32];
    end
  end

  // Walk at most two extension headers; a third one is beyond the window
  always_comb begin
    chain              = CHAIN_TRANSPORT;
    transport_protocol = ip4_protocol_s2;
    transport_offset   = OFFSET_W'(ip4_transport_offset_s2);
    transport_word     = ip4_transport_word_s2;
    if (ipv4_s2) begin
      if (ip4_fragment_s2) begin
        chain = CHAIN_FRAGMENT;
      end
    end else if (ip6_next_s2 == NH_FRAGMENT) begin
      chain = CHAIN_FRAGMENT;
    end else if (!is_extension(ip6_next_s2)) begin
      transport_protocol = ip6_next_s2;
      transport_offset   = OFFSET_W'(IPV6_HDR_BYTES);
      transport_word     = ip6_word40_s2;
    end else if (limit_s2 < LIMIT_W'(IPV6_HDR_BYTES + 2)) begin
      chain = CHAIN_CUT;
    end else if (ip6_ext1_next_s2 == NH_FRAGMENT) begin
      chain = CHAIN_FRAGMENT;
    end else if (!is_extension(ip6_ext1_next_s2)) begin
      transport_protocol = ip6_ext1_next_s2;
      transport_offset   = ip6_ext2_offset_s2;
      transport_word     = ip6_ext2_word_s2;
    end else if (ip6_ext2_offset_s2 + OFFSET_W'(2) > {5'b0, limit_s2}) begin
      chain = CHAIN_CUT;
    end else if (ip6_ext2_next == NH_FRAGMENT) begin
      chain = CHAIN_FRAGMENT;
    end else if (is_extension(ip6_ext2_next)) begin
      chain = CHAIN_BEYOND;
    end else begin
      transport_protocol = ip6_ext2_next;
      transport_offset   = ip6_ext3_offset;
      transport_word     = ip6_ext3_word;
    end
  end

  logic   [FRAME_SEQ_W-1:0] seq_s3;
  logic                     ended_s3;
  logic   [    LIMIT_W-1:0] limit_s3;
  logic                     vlan_valid_s3;
  logic   [           11:0] vlan_s3;
  logic                     non_ip_s3;
  logic                     ipv6_s3;
  logic                     early_malformed_s3;
  chain_e                   chain_s3;
  logic   [            7:0] protocol_s3;
  logic   [   OFFSET_W-1:0] transport_offset_s3;
  logic   [           31:0] transport_word_s3;
  logic   [          127:0] src_addr_s3;
  logic   [          127:0] dst_addr_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      seq_s3              <= seq_s2;
      ended_s3            <= ended_s2;
      limit_s3            <= limit_s2;
      vlan_valid_s3       <= vlan_valid_s2;
      vlan_s3             <= vlan_s2;
      non_ip_s3           <= !ipv4_s2 && !ipv6_s2;
      ipv6_s3             <= ipv6_s2;
      early_malformed_s3  <= early_malformed_s2;
      chain_s3            <= chain;
      protocol_s3         <= transport_protocol;
      transport_offset_s3 <= transport_offset;
      transport_word_s3   <= transport_word;
      src_addr_s3         <= src_addr_s2;
      dst_addr_s3         <= dst_addr_s2;
    end
  end

  // ===========================================================================
  // Stage 4: transport check, status and key
  // ===========================================================================

  logic                         is_tcp;
  logic                         is_udp;
  logic                         is_icmp;
  logic          [         4:0] transport_bytes;
  logic          [OFFSET_W-1:0] transport_end;
  logic                         transport_cut;
  parse_status_e                cut_status;
  parse_status_e                status;
  key_rec_t                     key;

  assign is_tcp          = (protocol_s3 == PROTO_TCP);
  assign is_udp          = (protocol_s3 == PROTO_UDP);
  assign is_icmp         = ipv6_s3 ? (protocol_s3 == PROTO_ICMPV6) : (protocol_s3 == PROTO_ICMP);
  assign transport_bytes = is_tcp ? 5'd20 : (is_udp || is_icmp) ? 5'd8 : 5'd0;
  assign transport_end   = transport_offset_s3 + OFFSET_W'(transport_bytes);
  assign transport_cut   = (transport_bytes != '0) && (transport_end > {5'b0, limit_s3});

  // A header past the limit is cut by the frame end if the frame ended in the window
  assign cut_status      = ended_s3 ? PARSE_MALFORMED : PARSE_BEYOND_WINDOW;

  always_comb begin
    if (non_ip_s3) begin
      status = PARSE_NON_IP;
    end else if (early_malformed_s3) begin
      status = PARSE_MALFORMED;
    end else if (chain_s3 == CHAIN_FRAGMENT) begin
      status = PARSE_FRAGMENT;
    end else if (chain_s3 == CHAIN_CUT) begin
      status = cut_status;
    end else if (chain_s3 == CHAIN_BEYOND) begin
      status = PARSE_BEYOND_WINDOW;
    end else if (transport_cut) begin
      status = cut_status;
    end else begin
      status = PARSE_OK;
    end
  end

  always_comb begin
    key            = '0;
    key.port       = 1'(PORT_INDEX);
    key.seq        = seq_s3;
    key.status     = status;
    key.vlan_valid = vlan_valid_s3;
    key.vlan       = vlan_s3;
    if (status == PARSE_OK) begin
      key.key.ip_v6    = ipv6_s3;
      key.key.protocol = protocol_s3;
      key.key.src_addr = src_addr_s3;
      key.key.dst_addr = dst_addr_s3;
      if (is_tcp || is_udp) begin
        key.key.src_port = field16(transport_word_s3[15:0]);
        key.key.dst_port = field16(transport_word_s3[31:16]);
      end else if (is_icmp) begin
        key.key.src_port = field16(transport_word_s3[15:0]);
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      parser_cls_key <= key;
    end
  end

endmodule
