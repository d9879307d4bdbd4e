// =============================================================================
// hep_coverage.svh : functional cover points of the top-level tests
// =============================================================================

class hep_coverage;

  int  drop_reason;
  int  parse_status;
  int  page_size;
  int  split_parts;
  int  credit_kind;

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

  function new();
    outcome_cg = new();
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

  function void report();
    $display("coverage: outcomes %0.1f%%, pages %0.1f%%, completion splits %0.1f%%, credit stalls %0.1f%%",
             outcome_cg.get_coverage(), page_cg.get_coverage(), completion_cg.get_coverage(),
             credit_cg.get_coverage());
  endfunction

endclass
