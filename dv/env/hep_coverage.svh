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
      bins several = {[3:8]};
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

  function new();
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
  endfunction

  function void sample_outcome(hep_outcome outcome);
    drop_reason = outcome.counter;
    parse_status = outcome.parse.status;
    outcome_cg.sample();
  endfunction

  function void sample_page(page_size_e size);
    page_size = size;
    page_cg.sample();
  endfunction

  function void sample_split(int parts);
    split_parts = parts;
    completion_cg.sample();
  endfunction

  function void sample_credit_stall(int kind);
    credit_kind = kind;
    credit_cg.sample();
  endfunction

  function void sample_outcome_port(hep_outcome outcome);
    drop_reason = outcome.counter;
    outcome_port = outcome.port;
    outcome_port_cg.sample();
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
  endfunction

  function void sample_buffer(page_size_e size, buffer_kind_e kind);
    buffer_page = size;
    buffer_kind = kind;
    page_fault_cg.sample();
  endfunction

  function void sample_invalidation(inval_scope_e scope, bit pinned);
    inval_scope = scope;
    inval_pinned = pinned;
    invalidation_cg.sample();
  endfunction

  function void sample_reset(event_kind_e kind, traffic_state_e traffic);
    reset_kind = kind;
    reset_traffic = traffic;
    reset_cg.sample();
  endfunction

  // Load in percent of the table's entries
  function void sample_flow_command(flow_op_e op, int load);
    flow_op = op;
    flow_result = -1;
    flow_load = load;
    flow_cg.sample();
  endfunction

  function void sample_flow_result(int result, int load);
    flow_op = -1;
    flow_result = result;
    flow_load = load;
    flow_cg.sample();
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
    $display("%s", line);
  endfunction

  function void report();
    $display("coverage: outcomes %0.1f%%, pages %0.1f%%, completion splits %0.1f%%, credit stalls %0.1f%%",
             outcome_cg.get_coverage(), page_cg.get_coverage(), completion_cg.get_coverage(),
             credit_cg.get_coverage());
    $display("coverage: outcome by port %0.1f%%, frame shape %0.1f%%, page by fault %0.1f%%, invalidation %0.1f%%, resets %0.1f%%, flow commands %0.1f%%",
             outcome_port_cg.get_coverage(), frame_shape_cg.get_coverage(),
             page_fault_cg.get_coverage(), invalidation_cg.get_coverage(),
             reset_cg.get_coverage(), flow_cg.get_coverage());
    report_bins();
  endfunction

endclass
