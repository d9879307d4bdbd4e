// =============================================================================
// hep_rand_frame.svh : constrained-random received frames
// =============================================================================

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

  // Set by the generator before randomize()
  bit [11:0]         vlan;
  bit                keyed;
  flow_key_t         key;

  rand int           length;
  rand int           tags;
  rand bit           outer_ad;
  rand bit [11:0]    inner_vlan;
  rand shape_l3_e    l3;
  rand shape_l4_e    l4;
  rand int           option_words;
  rand int           extensions;
  rand bit           fragment;
  rand bit           fragment_first;
  rand shape_fault_e fault;
  rand shape_end_e   ending;
  rand bit [31:0]    source4;
  rand bit [31:0]    destination4;
  rand bit [63:0]    source6_high;
  rand bit [63:0]    destination6_low;
  rand bit [15:0]    source_port;
  rand bit [15:0]    destination_port;
  rand int           extension_words;

  hep_frame          frame;

  constraint length_c {
    length dist {[60:127] :/ 35, [128:1518] :/ 40, [1519:9216] :/ 25};
  }

  constraint tags_c {
    if (vlan == 0) tags == 0;
    else tags inside {[1:2]};
    tags dist {0 := 1, 1 := 4, 2 := 2};
  }

  constraint l3_c {
    l3 dist {SHAPE_L3_IPV4 := 6, SHAPE_L3_IPV6 := 4, SHAPE_L3_OTHER := 1};
    l4 dist {SHAPE_L4_TCP := 4, SHAPE_L4_UDP := 4, SHAPE_L4_ICMP := 2, SHAPE_L4_OTHER := 1};
    option_words inside {[0:10]};
    option_words dist {0 := 3, [1:10] :/ 2};
    extensions inside {[0:3]};
    extensions dist {0 := 4, 1 := 2, 2 := 2, 3 := 1};
    extension_words inside {[0:2]};
    fragment dist {0 := 9, 1 := 1};
    destination_port dist {[0:15] :/ 1, [16:65535] :/ 1};
    fault dist {SHAPE_SOUND := 40, SHAPE_BAD_VERSION := 1, SHAPE_BAD_IHL := 1,
                SHAPE_LENGTH_BEYOND := 1, SHAPE_CUT_TRANSPORT := 2};
    ending dist {SHAPE_END_OK := 60, SHAPE_END_ERROR := 2, SHAPE_END_OVERSIZE := 1};
  }

  // Malformed shapes need the frame to end inside the parse window
  constraint fault_c {
    if (fault != SHAPE_SOUND) length <= 192;
    if (fault inside {SHAPE_BAD_VERSION, SHAPE_BAD_IHL}) l3 == SHAPE_L3_IPV4;
    if (fault != SHAPE_SOUND) l3 != SHAPE_L3_OTHER;
    if (fault == SHAPE_CUT_TRANSPORT) l4 != SHAPE_L4_OTHER && !fragment;
    if (ending != SHAPE_END_OK) fault == SHAPE_SOUND;
  }

  // A keyed frame carries the flow key of the generator
  constraint keyed_c {
    if (keyed) {
      fault == SHAPE_SOUND;
      ending == SHAPE_END_OK;
      !fragment;
      extensions <= 2;
      l3 == (key.ip_v6 ? SHAPE_L3_IPV6 : SHAPE_L3_IPV4);
      l4 == ((key.protocol == 8'd6) ? SHAPE_L4_TCP :
             (key.protocol == 8'd17) ? SHAPE_L4_UDP : SHAPE_L4_ICMP);
    }
  }

  function void post_randomize();
    int l3_start = -1;
    bit [7:0] protocol;
    bit [7:0] next_header;
    int l4_start;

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
