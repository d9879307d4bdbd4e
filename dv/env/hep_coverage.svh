// =============================================================================
// hep_coverage.svh : functional cover points of the top-level tests
// =============================================================================

class hep_coverage;

  int  drop_reason;
  int  parse_status;
  int  page_size;
  int  split_parts;
  int  credit_kind;

  // Random regression
  int  outcome_port;
  int  shape_tags;
  int  shape_l3;
  int  shape_l4;
  int  shape_extensions;
  int  shape_options;
  int  shape_fragment;
  int  shape_fault;
  int  shape_ending;
  int  shape_length;
  int  buffer_page;
  int  buffer_kind;
  int  inval_scope;
  int  inval_pinned;
  int  reset_kind;
  int  reset_traffic;
  int  flow_op;
  int  flow_result;
  int  flow_load;
  int  settle_phase;
  int  settle_reason;

  // Hits by bin name, for the bins that a run missed
  int     bin_hits[string];
  string  bin_names[$];

  covergroup outcome_cg;
    reason_cp : coverpoint drop_reason {
      bins malformed    = {CNT_DROP_MALFORMED};
      bins no_instance  = {CNT_DROP_NO_INSTANCE};
      bins flow         = {CNT_DROP_FLOW};
      bins acl          = {CNT_DROP_ACL};
      bins mac_error    = {CNT_DROP_MAC_ERROR};
      bins overflow     = {CNT_DROP_OVERFLOW};
      bins no_desc      = {CNT_DROP_NO_DESC};
      bins not_present  = {CNT_DROP_NOT_PRESENT};
      bins permission   = {CNT_DROP_PERMISSION};
      bins out_of_range = {CNT_DROP_OUT_OF_RANGE};
      bins read_error   = {CNT_DROP_READ_ERROR};
      bins vf_disabled  = {CNT_DROP_VF_DISABLED};
      bins delivered    = {CNT_RX_DELIVERED};
      bins forwarded    = {CNT_RX_FORWARDED};
    }
    status_cp : coverpoint parse_status {
      bins ok             = {PARSE_OK};
      bins beyond_window  = {PARSE_BEYOND_WINDOW};
      bins malformed      = {PARSE_MALFORMED};
      bins fragment       = {PARSE_FRAGMENT};
      bins non_ip         = {PARSE_NON_IP};
    }
  endgroup

  covergroup page_cg;
    size_cp : coverpoint page_size {
      bins page_4k = {PAGE_4K};
      bins page_2m = {PAGE_2M};
      bins page_1g = {PAGE_1G};
    }
  endgroup

  covergroup completion_cg;
    parts_cp : coverpoint split_parts {
      bins whole   = {1};
      bins two     = {2};
      bins several = {[3:$]};
    }
  endgroup

  covergroup credit_cg;
    stall_cp : coverpoint credit_kind {
      bins posted      = {CREDIT_PH};
      bins non_posted  = {CREDIT_NPH};
      bins completion  = {CREDIT_CPLH};
    }
  endgroup

  covergroup outcome_port_cg;
    outcome_reason_cp : coverpoint drop_reason {
      bins delivered    = {CNT_RX_DELIVERED};
      bins forwarded    = {CNT_RX_FORWARDED};
      bins malformed    = {CNT_DROP_MALFORMED};
      bins no_instance  = {CNT_DROP_NO_INSTANCE};
      bins flow         = {CNT_DROP_FLOW};
      bins acl          = {CNT_DROP_ACL};
      bins mac_error    = {CNT_DROP_MAC_ERROR};
      bins overflow     = {CNT_DROP_OVERFLOW};
      bins no_desc      = {CNT_DROP_NO_DESC};
      bins not_present  = {CNT_DROP_NOT_PRESENT};
      bins permission   = {CNT_DROP_PERMISSION};
      bins out_of_range = {CNT_DROP_OUT_OF_RANGE};
      bins read_error   = {CNT_DROP_READ_ERROR};
      bins vf_disabled  = {CNT_DROP_VF_DISABLED};
    }
    outcome_port_cp : coverpoint outcome_port {
      bins port0 = {0};
      bins port1 = {1};
    }
    reason_by_port_cx : cross outcome_reason_cp, outcome_port_cp;
  endgroup

  covergroup frame_shape_cg;
    shape_tags_cp : coverpoint shape_tags {
      bins untagged = {0};
      bins one      = {1};
      bins two      = {2};
    }
    shape_l3_cp : coverpoint shape_l3 {
      bins ipv4  = {SHAPE_L3_IPV4};
      bins ipv6  = {SHAPE_L3_IPV6};
      bins other = {SHAPE_L3_OTHER};
    }
    shape_l4_cp : coverpoint shape_l4 {
      bins tcp   = {SHAPE_L4_TCP};
      bins udp   = {SHAPE_L4_UDP};
      bins icmp  = {SHAPE_L4_ICMP};
      bins other = {SHAPE_L4_OTHER};
    }
    shape_extensions_cp : coverpoint shape_extensions {
      bins none  = {0};
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
    }
    shape_options_cp : coverpoint shape_options {
      bins none = {0};
      bins some = {[1:9]};
      bins most = {10};
    }
    shape_fragment_cp : coverpoint shape_fragment {
      bins whole    = {0};
      bins fragment = {1};
    }
    shape_fault_cp : coverpoint shape_fault {
      bins sound          = {SHAPE_SOUND};
      bins bad_version    = {SHAPE_BAD_VERSION};
      bins bad_ihl        = {SHAPE_BAD_IHL};
      bins length_beyond  = {SHAPE_LENGTH_BEYOND};
      bins cut_transport  = {SHAPE_CUT_TRANSPORT};
    }
    shape_ending_cp : coverpoint shape_ending {
      bins ok       = {SHAPE_END_OK};
      bins error    = {SHAPE_END_ERROR};
      bins oversize = {SHAPE_END_OVERSIZE};
    }
    shape_length_cp : coverpoint shape_length {
      bins minimum  = {[60:63]};
      bins short_size = {[64:127]};
      bins mid_size = {[128:1518]};
      bins jumbo    = {[1519:9215]};
      bins largest  = {9216};
      bins oversize = {[9729:$]};
    }
    l3_by_l4_cx   : cross shape_l3_cp, shape_l4_cp;
    l3_by_tags_cx : cross shape_l3_cp, shape_tags_cp;
  endgroup

  covergroup page_fault_cg;
    buffer_page_cp : coverpoint buffer_page {
      bins page_4k = {PAGE_4K};
      bins page_2m = {PAGE_2M};
      bins page_1g = {PAGE_1G};
    }
    buffer_kind_cp : coverpoint buffer_kind {
      bins mapped        = {BUFFER_MAPPED};
      bins hole          = {BUFFER_HOLE};
      bins no_permission = {BUFFER_NO_PERMISSION};
      bins out_of_range  = {BUFFER_OUT_OF_RANGE};
      bins walk_error    = {BUFFER_WALK_ERROR};
    }
    page_by_kind_cx : cross buffer_page_cp, buffer_kind_cp;
  endgroup

  covergroup invalidation_cg;
    inval_scope_cp : coverpoint inval_scope {
      bins page        = {INVAL_PAGE};
      bins range       = {INVAL_RANGE};
      bins whole       = {INVAL_FUNCTION};
      bins no_function = {INVAL_NO_FUNCTION};
    }
    inval_pinned_cp : coverpoint inval_pinned {
      bins quiet   = {0};
      bins traffic = {1};
    }
    scope_by_pinned_cx : cross inval_scope_cp, inval_pinned_cp;
  endgroup

  covergroup reset_cg;
    reset_kind_cp : coverpoint reset_kind {
      bins vf_flr        = {EVENT_VF_FLR};
      bins pf_flr        = {EVENT_PF_FLR};
      bins hot_reset     = {EVENT_HOT_RESET};
      bins rst_n         = {EVENT_RST_N};
      bins vf_enable     = {EVENT_VF_ENABLE_CYCLE};
      bins numvfs_write  = {EVENT_NUMVFS_WRITE};
    }
    reset_traffic_cp : coverpoint reset_traffic {
      bins idle = {TRAFFIC_IDLE};
      bins busy = {TRAFFIC_BUSY};
    }
    kind_by_traffic_cx : cross reset_kind_cp, reset_traffic_cp;
  endgroup

  covergroup flow_cg;
    flow_op_cp : coverpoint flow_op {
      bins insert_op = {FLOW_OP_INSERT};
      bins delete_op = {FLOW_OP_DELETE};
    }
    flow_result_cp : coverpoint flow_result {
      bins inserted  = {FLOW_RES_INSERTED};
      bins updated   = {FLOW_RES_UPDATED};
      bins deleted   = {FLOW_RES_DELETED};
      bins not_found = {FLOW_RES_NOT_FOUND};
      bins full      = {FLOW_RES_FULL};
      bins denied    = {FLOW_RES_DENIED};
    }
    flow_load_cp : coverpoint flow_load {
      bins below_25 = {[0:24]};
      bins below_50 = {[25:49]};
      bins below_80 = {[50:79]};
      bins above_80 = {[80:100]};
    }
    op_by_load_cx     : cross flow_op_cp, flow_load_cp;
    result_by_load_cx : cross flow_result_cp, flow_load_cp;
  endgroup

  // Settled outcomes of delivered frames by host latency phase
  covergroup settle_cg;
    settle_phase_cp : coverpoint settle_phase {
      bins normal           = {PHASE_NORMAL};
      bins slow_walks       = {PHASE_SLOW_WALKS};
      bins slow_descriptors = {PHASE_SLOW_DESCRIPTORS};
      bins slow_host        = {PHASE_SLOW_HOST};
    }
    settle_reason_cp : coverpoint settle_reason {
      bins delivered = {CNT_RX_DELIVERED};
      bins overflow  = {CNT_DROP_OVERFLOW};
      bins no_desc   = {CNT_DROP_NO_DESC};
    }
    phase_by_reason_cx : cross settle_phase_cp, settle_reason_cp;
  endgroup

  function new();
    settle_cg = new();
    outcome_cg = new();
    outcome_port_cg = new();
    frame_shape_cg = new();
    page_fault_cg = new();
    invalidation_cg = new();
    reset_cg = new();
    flow_cg = new();
    page_cg = new();
    completion_cg = new();
    credit_cg = new();
    declare_bins();
  endfunction

  function void sample_outcome(hep_outcome outcome);
    drop_reason = outcome.counter;
    parse_status = outcome.parse.status;
    outcome_cg.sample();
    tally_point("outcome_cg.reason_cp", "reason", drop_reason);
    tally_point("outcome_cg.status_cp", "status", parse_status);
  endfunction

  function void sample_page(page_size_e size);
    page_size = size;
    page_cg.sample();
    tally_point("page_cg.size_cp", "page", page_size);
  endfunction

  function void sample_split(int parts);
    split_parts = parts;
    completion_cg.sample();
    tally_point("completion_cg.parts_cp", "parts", split_parts);
  endfunction

  function void sample_credit_stall(int kind);
    credit_kind = kind;
    credit_cg.sample();
    tally_point("credit_cg.stall_cp", "credit", credit_kind);
  endfunction

  function void sample_outcome_port(hep_outcome outcome);
    drop_reason = outcome.counter;
    outcome_port = outcome.port;
    outcome_port_cg.sample();
    tally_point("outcome_port_cg.outcome_reason_cp", "reason", drop_reason);
    tally_point("outcome_port_cg.outcome_port_cp", "port", outcome_port);
    tally_cross("outcome_port_cg.reason_by_port_cx", "reason", drop_reason, "port", outcome_port);
  endfunction

  function void sample_shape(hep_rand_frame frame);
    shape_tags = frame.tags;
    shape_l3 = frame.l3;
    shape_l4 = frame.l4;
    shape_extensions = (frame.l3 == SHAPE_L3_IPV6) ? frame.extensions : 0;
    shape_options = (frame.l3 == SHAPE_L3_IPV4) ? frame.option_words : 0;
    shape_fragment = frame.fragment;
    shape_fault = frame.fault;
    shape_ending = frame.ending;
    shape_length = frame.frame.length();
    frame_shape_cg.sample();
    tally_point("frame_shape_cg.shape_tags_cp", "tags", shape_tags);
    tally_point("frame_shape_cg.shape_l3_cp", "l3", shape_l3);
    tally_point("frame_shape_cg.shape_l4_cp", "l4", shape_l4);
    tally_point("frame_shape_cg.shape_extensions_cp", "extensions", shape_extensions);
    tally_point("frame_shape_cg.shape_options_cp", "options", shape_options);
    tally_point("frame_shape_cg.shape_fragment_cp", "fragment", shape_fragment);
    tally_point("frame_shape_cg.shape_fault_cp", "fault", shape_fault);
    tally_point("frame_shape_cg.shape_ending_cp", "ending", shape_ending);
    tally_point("frame_shape_cg.shape_length_cp", "length", shape_length);
    tally_cross("frame_shape_cg.l3_by_l4_cx", "l3", shape_l3, "l4", shape_l4);
    tally_cross("frame_shape_cg.l3_by_tags_cx", "l3", shape_l3, "tags", shape_tags);
  endfunction

  function void sample_buffer(page_size_e size, buffer_kind_e kind);
    buffer_page = size;
    buffer_kind = kind;
    page_fault_cg.sample();
    tally_point("page_fault_cg.buffer_page_cp", "page", buffer_page);
    tally_point("page_fault_cg.buffer_kind_cp", "kind", buffer_kind);
    tally_cross("page_fault_cg.page_by_kind_cx", "page", buffer_page, "kind", buffer_kind);
  endfunction

  function void sample_invalidation(inval_scope_e scope, bit pinned);
    inval_scope = scope;
    inval_pinned = pinned;
    invalidation_cg.sample();
    tally_point("invalidation_cg.inval_scope_cp", "scope", inval_scope);
    tally_point("invalidation_cg.inval_pinned_cp", "pinned", inval_pinned);
    tally_cross("invalidation_cg.scope_by_pinned_cx", "scope", inval_scope, "pinned", inval_pinned);
  endfunction

  function void sample_reset(event_kind_e kind, traffic_state_e traffic);
    reset_kind = kind;
    reset_traffic = traffic;
    reset_cg.sample();
    tally_point("reset_cg.reset_kind_cp", "reset", reset_kind);
    tally_point("reset_cg.reset_traffic_cp", "traffic", reset_traffic);
    tally_cross("reset_cg.kind_by_traffic_cx", "reset", reset_kind, "traffic", reset_traffic);
  endfunction

  // Load in percent of the table's entries
  function void sample_flow_command(flow_op_e op, int load);
    flow_op = op;
    flow_result = -1;
    flow_load = load;
    flow_cg.sample();
    tally_flow();
  endfunction

  function void sample_settled(phase_kind_e phase, counter_e reason);
    settle_phase = phase;
    settle_reason = reason;
    settle_cg.sample();
    tally_point("settle_cg.settle_phase_cp", "phase", settle_phase);
    tally_point("settle_cg.settle_reason_cp", "settled", settle_reason);
    tally_cross("settle_cg.phase_by_reason_cx", "phase", settle_phase, "settled", settle_reason);
  endfunction

  function void sample_flow_result(int result, int load);
    flow_op = -1;
    flow_result = result;
    flow_load = load;
    flow_cg.sample();
    tally_flow();
  endfunction

  // ===========================================================================
  // Bins by name
  // ===========================================================================

  // Name of the bin that value falls in, for each kind of cover point above,
  // or an empty string outside every bin. Keep in step with the bins.
  static function string bin_of(string point, int value);
    case (point)
      "reason":
        case (value)
          CNT_DROP_MALFORMED:    return "malformed";
          CNT_DROP_NO_INSTANCE:  return "no_instance";
          CNT_DROP_FLOW:         return "flow";
          CNT_DROP_ACL:          return "acl";
          CNT_DROP_MAC_ERROR:    return "mac_error";
          CNT_DROP_OVERFLOW:     return "overflow";
          CNT_DROP_NO_DESC:      return "no_desc";
          CNT_DROP_NOT_PRESENT:  return "not_present";
          CNT_DROP_PERMISSION:   return "permission";
          CNT_DROP_OUT_OF_RANGE: return "out_of_range";
          CNT_DROP_READ_ERROR:   return "read_error";
          CNT_DROP_VF_DISABLED:  return "vf_disabled";
          CNT_RX_DELIVERED:      return "delivered";
          CNT_RX_FORWARDED:      return "forwarded";
          default:               return "";
        endcase
      "status":
        case (value)
          PARSE_OK:            return "ok";
          PARSE_BEYOND_WINDOW: return "beyond_window";
          PARSE_MALFORMED:     return "malformed";
          PARSE_FRAGMENT:      return "fragment";
          PARSE_NON_IP:        return "non_ip";
          default:             return "";
        endcase
      "page":
        case (value)
          PAGE_4K: return "page_4k";
          PAGE_2M: return "page_2m";
          PAGE_1G: return "page_1g";
          default: return "";
        endcase
      "parts":      return (value == 1) ? "whole" : (value == 2) ? "two" : (value >= 3) ? "several" : "";
      "credit":
        case (value)
          CREDIT_PH:   return "posted";
          CREDIT_NPH:  return "non_posted";
          CREDIT_CPLH: return "completion";
          default:     return "";
        endcase
      "port":       return (value == 0) ? "port0" : (value == 1) ? "port1" : "";
      "tags":       return (value == 0) ? "untagged" : (value == 1) ? "one" : (value == 2) ? "two" : "";
      "l3":
        case (value)
          SHAPE_L3_IPV4:  return "ipv4";
          SHAPE_L3_IPV6:  return "ipv6";
          SHAPE_L3_OTHER: return "other";
          default:        return "";
        endcase
      "l4":
        case (value)
          SHAPE_L4_TCP:   return "tcp";
          SHAPE_L4_UDP:   return "udp";
          SHAPE_L4_ICMP:  return "icmp";
          SHAPE_L4_OTHER: return "other";
          default:        return "";
        endcase
      "extensions":
        case (value)
          0:       return "none";
          1:       return "one";
          2:       return "two";
          3:       return "three";
          default: return "";
        endcase
      "options":    return (value == 0) ? "none" : (value >= 1 && value <= 9) ? "some" :
                           (value == 10) ? "most" : "";
      "fragment":   return (value == 0) ? "whole" : (value == 1) ? "fragment" : "";
      "fault":
        case (value)
          SHAPE_SOUND:         return "sound";
          SHAPE_BAD_VERSION:   return "bad_version";
          SHAPE_BAD_IHL:       return "bad_ihl";
          SHAPE_LENGTH_BEYOND: return "length_beyond";
          SHAPE_CUT_TRANSPORT: return "cut_transport";
          default:             return "";
        endcase
      "ending":
        case (value)
          SHAPE_END_OK:       return "ok";
          SHAPE_END_ERROR:    return "error";
          SHAPE_END_OVERSIZE: return "oversize";
          default:            return "";
        endcase
      "length":
        if (value >= 60 && value <= 63) return "minimum";
        else if (value >= 64 && value <= 127) return "short_size";
        else if (value >= 128 && value <= 1518) return "mid_size";
        else if (value >= 1519 && value <= 9215) return "jumbo";
        else if (value == 9216) return "largest";
        else if (value >= 9729) return "oversize";
        else return "";
      "kind":
        case (value)
          BUFFER_MAPPED:        return "mapped";
          BUFFER_HOLE:          return "hole";
          BUFFER_NO_PERMISSION: return "no_permission";
          BUFFER_OUT_OF_RANGE:  return "out_of_range";
          BUFFER_WALK_ERROR:    return "walk_error";
          default:              return "";
        endcase
      "scope":
        case (value)
          INVAL_PAGE:        return "page";
          INVAL_RANGE:       return "range";
          INVAL_FUNCTION:    return "whole";
          INVAL_NO_FUNCTION: return "no_function";
          default:           return "";
        endcase
      "pinned":     return (value == 0) ? "quiet" : (value == 1) ? "traffic" : "";
      "reset":
        case (value)
          EVENT_VF_FLR:          return "vf_flr";
          EVENT_PF_FLR:          return "pf_flr";
          EVENT_HOT_RESET:       return "hot_reset";
          EVENT_RST_N:           return "rst_n";
          EVENT_VF_ENABLE_CYCLE: return "vf_enable";
          EVENT_NUMVFS_WRITE:    return "numvfs_write";
          default:               return "";
        endcase
      "traffic":    return (value == TRAFFIC_IDLE) ? "idle" : (value == TRAFFIC_BUSY) ? "busy" : "";
      "flow_op":    return (value == FLOW_OP_INSERT) ? "insert_op" : (value == FLOW_OP_DELETE) ? "delete_op" : "";
      "flow_result":
        case (value)
          FLOW_RES_INSERTED:  return "inserted";
          FLOW_RES_UPDATED:   return "updated";
          FLOW_RES_DELETED:   return "deleted";
          FLOW_RES_NOT_FOUND: return "not_found";
          FLOW_RES_FULL:      return "full";
          FLOW_RES_DENIED:    return "denied";
          default:            return "";
        endcase
      "phase":
        case (value)
          PHASE_NORMAL:           return "normal";
          PHASE_SLOW_WALKS:       return "slow_walks";
          PHASE_SLOW_DESCRIPTORS: return "slow_descriptors";
          PHASE_SLOW_HOST:        return "slow_host";
          default:                return "";
        endcase
      "settled":
        case (value)
          CNT_RX_DELIVERED:  return "delivered";
          CNT_DROP_OVERFLOW: return "overflow";
          CNT_DROP_NO_DESC:  return "no_desc";
          default:           return "";
        endcase
      "load":
        if (value >= 0 && value <= 24) return "below_25";
        else if (value >= 25 && value <= 49) return "below_50";
        else if (value >= 50 && value <= 79) return "below_80";
        else if (value >= 80 && value <= 100) return "above_80";
        else return "";
      default:      return "";
    endcase
  endfunction

  // Bins of one kind of cover point, found by trying every value up to high
  static function void names_of(string point, int high, ref string names[$]);
    names.delete();
    for (int value = 0; value <= high; value++) begin
      string name = bin_of(point, value);
      bit known = 0;
      foreach (names[i]) if (names[i] == name) known = 1;
      if (name != "" && !known) names.push_back(name);
    end
  endfunction

  function void declare_point(string path, string point, int high);
    string names[$];
    names_of(point, high, names);
    foreach (names[i]) bin_names.push_back({path, ".", names[i]});
  endfunction

  function void declare_cross(string path, string point_a, int high_a, string point_b, int high_b);
    string names_a[$];
    string names_b[$];
    names_of(point_a, high_a, names_a);
    names_of(point_b, high_b, names_b);
    foreach (names_a[a]) foreach (names_b[b]) bin_names.push_back({path, ".", names_a[a], ".", names_b[b]});
  endfunction

  function void declare_bins();
    declare_point("outcome_cg.reason_cp", "reason", 15);
    declare_point("outcome_cg.status_cp", "status", 7);
    declare_point("page_cg.size_cp", "page", 3);
    declare_point("completion_cg.parts_cp", "parts", 3);
    declare_point("credit_cg.stall_cp", "credit", 5);
    declare_point("outcome_port_cg.outcome_reason_cp", "reason", 15);
    declare_point("outcome_port_cg.outcome_port_cp", "port", 1);
    declare_cross("outcome_port_cg.reason_by_port_cx", "reason", 15, "port", 1);
    declare_point("frame_shape_cg.shape_tags_cp", "tags", 2);
    declare_point("frame_shape_cg.shape_l3_cp", "l3", 2);
    declare_point("frame_shape_cg.shape_l4_cp", "l4", 3);
    declare_point("frame_shape_cg.shape_extensions_cp", "extensions", 3);
    declare_point("frame_shape_cg.shape_options_cp", "options", 10);
    declare_point("frame_shape_cg.shape_fragment_cp", "fragment", 1);
    declare_point("frame_shape_cg.shape_fault_cp", "fault", 4);
    declare_point("frame_shape_cg.shape_ending_cp", "ending", 2);
    declare_point("frame_shape_cg.shape_length_cp", "length", 9729);
    declare_cross("frame_shape_cg.l3_by_l4_cx", "l3", 2, "l4", 3);
    declare_cross("frame_shape_cg.l3_by_tags_cx", "l3", 2, "tags", 2);
    declare_point("page_fault_cg.buffer_page_cp", "page", 3);
    declare_point("page_fault_cg.buffer_kind_cp", "kind", 4);
    declare_cross("page_fault_cg.page_by_kind_cx", "page", 3, "kind", 4);
    declare_point("invalidation_cg.inval_scope_cp", "scope", 3);
    declare_point("invalidation_cg.inval_pinned_cp", "pinned", 1);
    declare_cross("invalidation_cg.scope_by_pinned_cx", "scope", 3, "pinned", 1);
    declare_point("reset_cg.reset_kind_cp", "reset", 6);
    declare_point("reset_cg.reset_traffic_cp", "traffic", 1);
    declare_cross("reset_cg.kind_by_traffic_cx", "reset", 6, "traffic", 1);
    declare_point("flow_cg.flow_op_cp", "flow_op", 1);
    declare_point("flow_cg.flow_result_cp", "flow_result", 5);
    declare_point("flow_cg.flow_load_cp", "load", 100);
    declare_cross("flow_cg.op_by_load_cx", "flow_op", 1, "load", 100);
    declare_cross("flow_cg.result_by_load_cx", "flow_result", 5, "load", 100);
    declare_point("settle_cg.settle_phase_cp", "phase", 3);
    declare_point("settle_cg.settle_reason_cp", "settled", 15);
    declare_cross("settle_cg.phase_by_reason_cx", "phase", 3, "settled", 15);
  endfunction

  function void tally_point(string path, string point, int value);
    string name = bin_of(point, value);
    if (name != "") bin_hits[{path, ".", name}]++;
  endfunction

  function void tally_cross(string path, string point_a, int value_a, string point_b, int value_b);
    string name_a = bin_of(point_a, value_a);
    string name_b = bin_of(point_b, value_b);
    if (name_a != "" && name_b != "") bin_hits[{path, ".", name_a, ".", name_b}]++;
  endfunction

  function void tally_flow();
    tally_point("flow_cg.flow_op_cp", "flow_op", flow_op);
    tally_point("flow_cg.flow_result_cp", "flow_result", flow_result);
    tally_point("flow_cg.flow_load_cp", "load", flow_load);
    tally_cross("flow_cg.op_by_load_cx", "flow_op", flow_op, "load", flow_load);
    tally_cross("flow_cg.result_by_load_cx", "flow_result", flow_result, "load", flow_load);
  endfunction

  // Every bin of the plan that the run left empty, on one line. A covergroup
  // with no bin hit is named once, with its number of bins.
  function void report_missed();
    string line = $sformatf("coverage missed %0d of %0d:", bin_names.size() - bin_hits.size(),
                            bin_names.size());
    int bins_in_group[string];
    int hits_in_group[string];
    foreach (bin_names[i]) begin
      string group = group_of(bin_names[i]);
      bins_in_group[group]++;
      if (bin_hits.exists(bin_names[i])) hits_in_group[group]++;
    end
    foreach (bin_names[i]) begin
      string group = group_of(bin_names[i]);
      if (bin_hits.exists(bin_names[i])) continue;
      if (hits_in_group.exists(group)) begin
        line = {line, " ", bin_names[i]};
      end else if (bins_in_group[group] > 0) begin
        line = {line, $sformatf(" %s (all %0d)", group, bins_in_group[group])};
        bins_in_group[group] = 0;
      end
    end
    $display("%s", line);
  endfunction

  static function string group_of(string name);
    for (int i = 0; i < name.len(); i++) if (name[i] == ".") return name.substr(0, i - 1);
    return name;
  endfunction

  // Bins hit and bins in all, crosses included, of each covergroup
  function void report_bins();
    int covered;
    int total;
    string line = "coverage bins:";
    void'(outcome_cg.get_coverage(covered, total));
    line = {line, $sformatf(" outcome_cg %0d/%0d", covered, total)};
    void'(page_cg.get_coverage(covered, total));
    line = {line, $sformatf(", page_cg %0d/%0d", covered, total)};
    void'(completion_cg.get_coverage(covered, total));
    line = {line, $sformatf(", completion_cg %0d/%0d", covered, total)};
    void'(credit_cg.get_coverage(covered, total));
    line = {line, $sformatf(", credit_cg %0d/%0d", covered, total)};
    void'(outcome_port_cg.get_coverage(covered, total));
    line = {line, $sformatf(", outcome_port_cg %0d/%0d", covered, total)};
    void'(frame_shape_cg.get_coverage(covered, total));
    line = {line, $sformatf(", frame_shape_cg %0d/%0d", covered, total)};
    void'(page_fault_cg.get_coverage(covered, total));
    line = {line, $sformatf(", page_fault_cg %0d/%0d", covered, total)};
    void'(invalidation_cg.get_coverage(covered, total));
    line = {line, $sformatf(", invalidation_cg %0d/%0d", covered, total)};
    void'(reset_cg.get_coverage(covered, total));
    line = {line, $sformatf(", reset_cg %0d/%0d", covered, total)};
    void'(flow_cg.get_coverage(covered, total));
    line = {line, $sformatf(", flow_cg %0d/%0d", covered, total)};
    void'(settle_cg.get_coverage(covered, total));
    line = {line, $sformatf(", settle_cg %0d/%0d", covered, total)};
    $display("%s", line);
  endfunction

  function void report();
    $display("coverage: outcomes %0.1f%%, pages %0.1f%%, completion splits %0.1f%%, credit stalls %0.1f%%",
             outcome_cg.get_coverage(), page_cg.get_coverage(), completion_cg.get_coverage(),
             credit_cg.get_coverage());
    $display("coverage: outcome by port %0.1f%%, frame shape %0.1f%%, page by fault %0.1f%%, invalidation %0.1f%%, resets %0.1f%%, flow commands %0.1f%%, settled outcomes %0.1f%%",
             outcome_port_cg.get_coverage(), frame_shape_cg.get_coverage(),
             page_fault_cg.get_coverage(), invalidation_cg.get_coverage(),
             reset_cg.get_coverage(), flow_cg.get_coverage(), settle_cg.get_coverage());
    report_bins();
    report_missed();
  endfunction

endclass
