// =============================================================================
// hep_rand_frame.svh : constrained-random received frames
// =============================================================================

// =============================================================================
// Weighted draws
// =============================================================================

// The rand classes randomize plain 30-bit draws only and map them to weighted
// choices in post_randomize(). Verilator's randomize() refuses some dist
// constraints and is slow on the rest, so no class uses dist.
typedef bit [29:0] draw_t;

class hep_rand_pick;

  // Index of the entry that draw picks by weight among the allowed entries,
  // or -1 when none is allowed
  static function int weighted(draw_t draw, int weights[$], bit [31:0] allowed = '1);
    longint unsigned total = 0;
    longint unsigned point;
    foreach (weights[i]) if (allowed[i]) total += longint'(weights[i]);
    point = (longint'(draw) * total) >> 30;
    foreach (weights[i]) begin
      if (!allowed[i]) continue;
      if (point < longint'(weights[i])) return i;
      point -= longint'(weights[i]);
    end
    return -1;
  endfunction

  // Value in [low, high], uniform
  static function int uniform(draw_t draw, int low, int high);
    return low + int'(longint'(draw) % longint'(high - low + 1));
  endfunction

  // One of two values, with weights
  static function bit chance(draw_t draw, int weight_0, int weight_1);
    return weighted(draw, '{weight_0, weight_1}) == 1;
  endfunction

endclass

typedef enum int {
  SHAPE_L3_IPV4,
  SHAPE_L3_IPV6,
  SHAPE_L3_OTHER
} shape_l3_e;

typedef enum int {
  SHAPE_L4_TCP,
  SHAPE_L4_UDP,
  SHAPE_L4_ICMP,
  SHAPE_L4_OTHER
} shape_l4_e;

typedef enum int {
  SHAPE_SOUND,
  SHAPE_BAD_VERSION,
  SHAPE_BAD_IHL,
  SHAPE_LENGTH_BEYOND,
  SHAPE_CUT_TRANSPORT
} shape_fault_e;

typedef enum int {
  SHAPE_END_OK,
  SHAPE_END_ERROR,
  SHAPE_END_OVERSIZE
} shape_end_e;

class hep_rand_frame;

  // Set by the generator before randomize(). A fixed length above 0 gives a
  // frame of that length, and sound_only a well-formed one, as TX data.
  bit [11:0]         vlan;
  bit                keyed;
  flow_key_t         key;
  int                fixed_length;
  bit                sound_only;

  rand bit           outer_ad;
  rand bit [11:0]    inner_vlan;
  rand bit           fragment_first;
  rand bit [31:0]    source4;
  rand bit [31:0]    destination4;
  rand bit [63:0]    source6_high;
  rand bit [63:0]    destination6_low;
  rand bit [15:0]    source_port;
  rand int           extension_words;

  rand draw_t        length_band_draw;
  rand draw_t        length_draw;
  rand draw_t        tags_draw;
  rand draw_t        l3_draw;
  rand draw_t        l4_draw;
  rand draw_t        options_draw;
  rand draw_t        extensions_draw;
  rand draw_t        fragment_draw;
  rand draw_t        port_band_draw;
  rand draw_t        port_draw;
  rand draw_t        fault_draw;
  rand draw_t        ending_draw;

  int                length;
  int                tags;
  shape_l3_e         l3;
  shape_l4_e         l4;
  int                option_words;
  int                extensions;
  bit                fragment;
  shape_fault_e      fault;
  shape_end_e        ending;
  bit [15:0]         destination_port;

  hep_frame          frame;

  constraint words_c {
    extension_words inside {[0:2]};
  }

  // Weights of the shapes, and the rules that tie them together. Malformed
  // shapes need the frame to end inside the parse window, and a keyed frame
  // carries the flow key of the generator.
  function void draw_shape();
    bit [31:0] allowed;

    if (keyed || sound_only) ending = SHAPE_END_OK;
    else ending = shape_end_e'(hep_rand_pick::weighted(ending_draw, '{60, 2, 1}));

    if (keyed || sound_only || ending != SHAPE_END_OK || fixed_length > 192) fault = SHAPE_SOUND;
    else fault = shape_fault_e'(hep_rand_pick::weighted(fault_draw, '{40, 1, 1, 1, 2}));

    if (keyed) begin
      l3 = key.ip_v6 ? SHAPE_L3_IPV6 : SHAPE_L3_IPV4;
      l4 = (key.protocol == 8'd6)  ? SHAPE_L4_TCP :
           (key.protocol == 8'd17) ? SHAPE_L4_UDP : SHAPE_L4_ICMP;
    end else begin
      allowed = '1;
      if (fault != SHAPE_SOUND) allowed[SHAPE_L3_OTHER] = 0;
      if (fault inside {SHAPE_BAD_VERSION, SHAPE_BAD_IHL}) allowed = 1 << SHAPE_L3_IPV4;
      l3 = shape_l3_e'(hep_rand_pick::weighted(l3_draw, '{6, 4, 1}, allowed));
      allowed = '1;
      if (fault == SHAPE_CUT_TRANSPORT) allowed[SHAPE_L4_OTHER] = 0;
      l4 = shape_l4_e'(hep_rand_pick::weighted(l4_draw, '{4, 4, 2, 1}, allowed));
    end

    fragment = !keyed && fault != SHAPE_CUT_TRANSPORT && hep_rand_pick::chance(fragment_draw, 9, 1);
    extensions = hep_rand_pick::weighted(extensions_draw, '{4, 2, 2, 1}, keyed ? 32'b0111 : '1);
    option_words = hep_rand_pick::chance(options_draw, 3, 2) ?
                   hep_rand_pick::uniform(options_draw, 1, 10) : 0;
    tags = (vlan == 0) ? 0 : hep_rand_pick::weighted(tags_draw, '{1, 4, 2}, 32'b110);
    destination_port = hep_rand_pick::chance(port_band_draw, 1, 1) ?
                       16'(hep_rand_pick::uniform(port_draw, 16, 65535)) :
                       16'(hep_rand_pick::uniform(port_draw, 0, 15));

    // Bands of 68, 1,391 and 7,697 lengths at 35, 40 and 24, each length of a
    // band equally likely, and the largest frame at 1. A malformed shape keeps
    // only lengths up to 192.
    if (fixed_length > 0) begin
      length = fixed_length;
    end else if (fault != SHAPE_SOUND) begin
      length = (hep_rand_pick::weighted(length_band_draw, '{35 * 1391, 40 * 65}) == 0) ?
               hep_rand_pick::uniform(length_draw, 60, 127) :
               hep_rand_pick::uniform(length_draw, 128, 192);
    end else begin
      case (hep_rand_pick::weighted(length_band_draw, '{35, 40, 24, 1}))
        0:       length = hep_rand_pick::uniform(length_draw, 60, 127);
        1:       length = hep_rand_pick::uniform(length_draw, 128, 1518);
        2:       length = hep_rand_pick::uniform(length_draw, 1519, 9215);
        default: length = 9216;
      endcase
    end
  endfunction

  function void post_randomize();
    int l3_start = -1;
    bit [7:0] protocol;
    bit [7:0] next_header;
    int l4_start;

    draw_shape();
    frame = new();
    frame.ethernet();
    if (tags >= 1) frame.vlan_tag(vlan, outer_ad ? 16'h88A8 : 16'h8100);
    if (tags == 2) frame.vlan_tag(inner_vlan);

    case (l4)
      SHAPE_L4_TCP:  protocol = 8'd6;
      SHAPE_L4_UDP:  protocol = 8'd17;
      SHAPE_L4_ICMP: protocol = (l3 == SHAPE_L3_IPV6) ? 8'd58 : 8'd1;
      default:       protocol = 8'd47;
    endcase

    // Network header
    case (l3)
      SHAPE_L3_IPV4: begin
        bit [31:0] source = keyed ? key.src_addr[31:0] : source4;
        bit [31:0] destination = keyed ? key.dst_addr[31:0] : destination4;
        frame.ethertype(16'h0800);
        l3_start = frame.ipv4(protocol, source, destination, option_words,
                              fragment && fragment_first, fragment && !fragment_first ? 13'd185 : 13'd0);
      end
      SHAPE_L3_IPV6: begin
        bit [127:0] source = keyed ? key.src_addr : {source6_high, 32'h0, source4};
        bit [127:0] destination = keyed ? key.dst_addr : {64'h2001_0DB8_0000_0000, destination6_low};
        int count = extensions + (fragment ? 1 : 0);
        bit [7:0] chain[$];
        frame.ethertype(16'h86DD);
        for (int i = 0; i < extensions; i++) chain.push_back((i == 0) ? 8'd0 : (i % 2) ? 8'd60 : 8'd43);
        if (fragment) chain.insert(extensions == 0 ? 0 : 1, 8'd44);
        next_header = (count > 0) ? chain[0] : protocol;
        l3_start = frame.ipv6(next_header, source, destination);
        for (int i = 0; i < count; i++) begin
          bit [7:0] following = (i + 1 < count) ? chain[i + 1] : protocol;
          if (chain[i] == 8'd44) frame.ipv6_fragment(following, fragment_first ? 13'd0 : 13'd185);
          else frame.ipv6_extension(following, extension_words);
        end
      end
      default: frame.ethertype(16'h0806);
    endcase

    // Transport header
    l4_start = frame.bytes.size();
    if (l3 != SHAPE_L3_OTHER) begin
      bit [15:0] source = keyed ? key.src_port : source_port;
      bit [15:0] destination = keyed ? key.dst_port : destination_port;
      case (l4)
        SHAPE_L4_TCP:  frame.tcp(source, destination);
        SHAPE_L4_UDP:  frame.udp(source, destination);
        SHAPE_L4_ICMP: frame.icmp(source[15:8], source[7:0]);
        default:       frame.append(8);
      endcase
    end

    // Length, then the faults that need the final length
    if (fault == SHAPE_CUT_TRANSPORT) begin
      int cut = l4_start + 1 + (length % 7);
      frame.bytes = frame.bytes[0:((cut < frame.bytes.size()) ? cut : frame.bytes.size()) - 1];
      length = (frame.bytes.size() < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : frame.bytes.size();
      if (frame.bytes.size() < MIN_FRAME_BYTES) begin
        // Too short to cut at the minimum length, so the IP length is made to lie
        fault = SHAPE_LENGTH_BEYOND;
      end
    end
    if (ending == SHAPE_END_OVERSIZE) length = MAX_FRAME_BYTES + 1 + (length % 64);
    if (length < frame.bytes.size()) length = frame.bytes.size();
    frame.finish(length, l3_start, l3 == SHAPE_L3_IPV6);
    case (fault)
      SHAPE_BAD_VERSION:   frame.bytes[l3_start] = {4'd6, frame.bytes[l3_start][3:0]};
      SHAPE_BAD_IHL:       frame.bytes[l3_start] = {4'd4, 4'(option_words % 5)};
      SHAPE_LENGTH_BEYOND: begin
        if (l3 == SHAPE_L3_IPV6) frame.put16(l3_start + 4, 16'(length - l3_start - 40 + 9));
        else frame.put16(l3_start + 2, 16'(length - l3_start + 9));
      end
      default: ;
    endcase
    frame.error = (ending == SHAPE_END_ERROR);
  endfunction

  function string describe();
    return $sformatf("%0d bytes, %0d tags, %s %s, options %0d, extensions %0d%s, %s, %s",
                     length, tags, l3.name(), l4.name(), option_words, extensions,
                     fragment ? " fragment" : "", fault.name(), ending.name());
  endfunction

endclass
