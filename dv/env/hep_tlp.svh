// =============================================================================
// hep_tlp.svh : PCI Express TLP encode and decode
// =============================================================================

typedef enum bit [7:0] {
  FT_MRD32  = 8'h00,
  FT_MRD64  = 8'h20,
  FT_MRDLK  = 8'h01,
  FT_MWR32  = 8'h40,
  FT_MWR64  = 8'h60,
  FT_IORD   = 8'h02,
  FT_IOWR   = 8'h42,
  FT_CFGRD0 = 8'h04,
  FT_CFGWR0 = 8'h44,
  FT_CFGRD1 = 8'h05,
  FT_CFGWR1 = 8'h45,
  FT_CPL    = 8'h0A,
  FT_CPLD   = 8'h4A,
  FT_FETCHADD32 = 8'h4C,
  FT_MSG_RC = 8'h30,
  FT_MSGD_RC = 8'h70
} tlp_ft_e;

typedef enum int {
  TLP_CLASS_POSTED,
  TLP_CLASS_NON_POSTED,
  TLP_CLASS_COMPLETION
} tlp_class_e;

class hep_tlp;

  bit [7:0]         fmt_type;
  bit [9:0]         length;
  bit [2:0]         tc;
  bit [2:0]         attr;
  bit               td;
  bit               ep;
  bit [15:0]        requester_id;
  bit [7:0]         tag;
  bit [3:0]         first_be;
  bit [3:0]         last_be;
  bit [63:0]        address;
  bit [15:0]        completer_id;
  bit [2:0]         status;
  bit               bcm;
  bit [11:0]        byte_count;
  bit [6:0]         lower_address;
  bit [9:0]         register_number;
  bit [7:0]         message_code;
  bit [63:0]        message_words;
  byte unsigned     data[$];

  // Link order and cycle of the beat that carried the start
  longint unsigned  link_order;
  longint unsigned  cycle;

  // Cycle of the last beat of a request sent by the root complex
  longint unsigned  arrival;

  // ===========================================================================
  // Kind
  // ===========================================================================

  function bit has_data();
    return fmt_type[6];
  endfunction

  function bit four_dw();
    return fmt_type[5];
  endfunction

  function int header_dw();
    return four_dw() ? 4 : 3;
  endfunction

  function bit is_mem_read();
    return fmt_type inside {FT_MRD32, FT_MRD64};
  endfunction

  function bit is_mem_write();
    return fmt_type inside {FT_MWR32, FT_MWR64};
  endfunction

  function bit is_completion();
    return fmt_type[4:1] == 4'b0101;
  endfunction

  function bit is_message();
    return fmt_type[4:3] == 2'b10;
  endfunction

  function bit is_config();
    return fmt_type[4:1] == 4'b0010;
  endfunction

  function tlp_class_e tlp_class();
    if (is_completion()) return TLP_CLASS_COMPLETION;
    if (is_mem_write() || is_message()) return TLP_CLASS_POSTED;
    return TLP_CLASS_NON_POSTED;
  endfunction

  function int payload_dw();
    return has_data() ? ((length == 0) ? 1024 : int'(length)) : 0;
  endfunction

  // Data credits are 16 bytes each
  function int data_credits();
    return (payload_dw() + 3) / 4;
  endfunction

  // ===========================================================================
  // Builders
  // ===========================================================================

  static function hep_tlp mem_read(bit [63:0] address, int bytes, bit [15:0] requester_id,
                                   bit [7:0] tag);
    hep_tlp tlp = new();
    tlp.fmt_type = (address >= 64'h1_0000_0000) ? FT_MRD64 : FT_MRD32;
    tlp.requester_id = requester_id;
    tlp.tag = tag;
    tlp.set_span(address, bytes);
    return tlp;
  endfunction

  static function hep_tlp mem_write(bit [63:0] address, byte unsigned bytes[$],
                                    bit [15:0] requester_id);
    hep_tlp tlp = new();
    int offset = address[1:0];
    tlp.fmt_type = (address >= 64'h1_0000_0000) ? FT_MWR64 : FT_MWR32;
    tlp.requester_id = requester_id;
    tlp.set_span(address, bytes.size());
    tlp.data.delete();
    repeat (offset) tlp.data.push_back(8'h00);
    foreach (bytes[i]) tlp.data.push_back(bytes[i]);
    while (tlp.data.size() % 4 != 0) tlp.data.push_back(8'h00);
    return tlp;
  endfunction

  static function hep_tlp config_request(bit write, bit type1, bit [15:0] destination,
                                         bit [11:0] offset, bit [31:0] value, bit [3:0] be,
                                         bit [15:0] requester_id, bit [7:0] tag);
    hep_tlp tlp = new();
    tlp.fmt_type = write ? (type1 ? FT_CFGWR1 : FT_CFGWR0) : (type1 ? FT_CFGRD1 : FT_CFGRD0);
    tlp.length = 1;
    tlp.first_be = be;
    tlp.last_be = 0;
    tlp.requester_id = requester_id;
    tlp.tag = tag;
    tlp.completer_id = destination;
    tlp.register_number = offset[11:2];
    if (write) for (int i = 0; i < 4; i++) tlp.data.push_back(value[8*i +: 8]);
    return tlp;
  endfunction

  static function hep_tlp completion(bit [15:0] completer_id, bit [15:0] requester_id,
                                     bit [7:0] tag, bit [2:0] status, bit [11:0] byte_count,
                                     bit [6:0] lower_address, byte unsigned dwords[$]);
    hep_tlp tlp = new();
    tlp.fmt_type = (dwords.size() > 0) ? FT_CPLD : FT_CPL;
    tlp.completer_id = completer_id;
    tlp.requester_id = requester_id;
    tlp.tag = tag;
    tlp.status = status;
    tlp.byte_count = byte_count;
    tlp.lower_address = lower_address;
    tlp.data = dwords;
    tlp.length = dwords.size() / 4;
    return tlp;
  endfunction

  // Length and byte enables of a request for bytes at address
  function void set_span(bit [63:0] start, int bytes);
    bit [63:0] last = start + bytes - 1;
    int dwords = int'((last >> 2) - (start >> 2)) + 1;
    address = {start[63:2], 2'b00};
    length = dwords[9:0];
    first_be = 4'hF << start[1:0];
    if (dwords == 1) begin
      first_be &= 4'hF >> (3 - last[1:0]);
      last_be = 0;
    end else begin
      last_be = 4'hF >> (3 - last[1:0]);
    end
  endfunction

  // First byte address and byte count of a memory request
  function bit [63:0] first_byte();
    for (int i = 0; i < 4; i++) if (first_be[i]) return address + i;
    return address;
  endfunction

  function int request_bytes();
    int lead = 0;
    int trail = 0;
    if (length == 1) begin
      int low = -1;
      int high = -1;
      for (int i = 0; i < 4; i++) if (first_be[i]) begin
        if (low < 0) low = i;
        high = i;
      end
      return (low < 0) ? 1 : high - low + 1;
    end
    for (int i = 0; i < 4 && !first_be[i]; i++) lead++;
    for (int i = 3; i >= 0 && !last_be[i]; i--) trail++;
    return payload_dw_of_request() * 4 - lead - trail;
  endfunction

  function int payload_dw_of_request();
    return (length == 0) ? 1024 : int'(length);
  endfunction

  // ===========================================================================
  // Encode and decode, header dwords big endian as on the link
  // ===========================================================================

  function void encode(ref byte unsigned bytes[$]);
    bit [31:0] header[4];
    header[0] = {fmt_type, 1'b0, tc, 1'b0, attr[2], 2'b00, td, ep, attr[1:0], 2'b00, length};
    if (is_completion()) begin
      header[1] = {completer_id, status, bcm, byte_count};
      header[2] = {requester_id, tag, 1'b0, lower_address};
    end else if (is_message()) begin
      header[1] = {requester_id, tag, message_code};
      header[2] = message_words[63:32];
      header[3] = message_words[31:0];
    end else if (is_config()) begin
      header[1] = {requester_id, tag, last_be, first_be};
      header[2] = {completer_id, 4'h0, register_number[9:6], register_number[5:0], 2'b00};
    end else begin
      header[1] = {requester_id, tag, last_be, first_be};
      if (four_dw()) begin
        header[2] = address[63:32];
        header[3] = {address[31:2], 2'b00};
      end else begin
        header[2] = {address[31:2], 2'b00};
      end
    end
    bytes.delete();
    for (int i = 0; i < header_dw(); i++)
      for (int j = 3; j >= 0; j--) bytes.push_back(header[i][8*j +: 8]);
    foreach (data[i]) bytes.push_back(data[i]);
  endfunction

  // Returns 0 when the bytes do not hold a whole header
  function bit decode(const ref byte unsigned bytes[$]);
    bit [31:0] header[4];
    int words;
    if (bytes.size() < 12) return 0;
    header[0] = {bytes[0], bytes[1], bytes[2], bytes[3]};
    fmt_type = header[0][31:24];
    words = header_dw();
    if (bytes.size() < 4 * words) return 0;
    for (int i = 1; i < words; i++)
      header[i] = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
    tc     = header[0][22:20];
    attr   = {header[0][18], header[0][13:12]};
    td     = header[0][15];
    ep     = header[0][14];
    length = header[0][9:0];
    if (is_completion()) begin
      completer_id  = header[1][31:16];
      status        = header[1][15:13];
      bcm           = header[1][12];
      byte_count    = header[1][11:0];
      requester_id  = header[2][31:16];
      tag           = header[2][15:8];
      lower_address = header[2][6:0];
    end else if (is_message()) begin
      requester_id  = header[1][31:16];
      tag           = header[1][15:8];
      message_code  = header[1][7:0];
      message_words = {header[2], header[3]};
    end else begin
      requester_id = header[1][31:16];
      tag          = header[1][15:8];
      last_be      = header[1][7:4];
      first_be     = header[1][3:0];
      if (is_config()) begin
        completer_id    = header[2][31:16];
        register_number = {header[2][11:8], header[2][7:2]};
      end else if (four_dw()) begin
        address = {header[2], header[3][31:2], 2'b00};
      end else begin
        address = {32'h0, header[2][31:2], 2'b00};
      end
    end
    data.delete();
    for (int i = 4 * words; i < bytes.size(); i++) data.push_back(bytes[i]);
    return 1;
  endfunction

  // First four header dwords as the AER header log holds them
  function bit [127:0] header_log();
    byte unsigned bytes[$];
    bit [127:0] log = '0;
    encode(bytes);
    for (int i = 0; i < 4 * header_dw(); i++) log[127 - 8*i -: 8] = bytes[i];
    return log;
  endfunction

  function string name();
    case (fmt_type)
      FT_MRD32:  return "MRd32";
      FT_MRD64:  return "MRd64";
      FT_MWR32:  return "MWr32";
      FT_MWR64:  return "MWr64";
      FT_CFGRD0: return "CfgRd0";
      FT_CFGWR0: return "CfgWr0";
      FT_CFGRD1: return "CfgRd1";
      FT_CFGWR1: return "CfgWr1";
      FT_CPL:    return "Cpl";
      FT_CPLD:   return "CplD";
      default:   return is_message() ? "Msg" : $sformatf("TLP(%02h)", fmt_type);
    endcase
  endfunction

  function string describe();
    if (is_completion())
      return $sformatf("%s cid=%04h rid=%04h tag=%0d st=%0d bc=%0d la=%02h len=%0d ep=%0b",
                       name(), completer_id, requester_id, tag, status, byte_count,
                       lower_address, length, ep);
    if (is_message())
      return $sformatf("%s rid=%04h code=%02h", name(), requester_id, message_code);
    return $sformatf("%s rid=%04h tag=%0d addr=%h len=%0d be=%h/%h ep=%0b", name(),
                     requester_id, tag, address, length, first_be, last_be, ep);
  endfunction

endclass
