// =============================================================================
// hep_flow_table_pkg.sv : flow command and result records
// =============================================================================

package hep_flow_table_pkg;

  import hep_pkg::*;

  typedef struct packed {
    flow_op_e              op;
    logic [FUNC_W-1:0]     issuer;
    logic [FLOW_GEN_W-1:0] stamp;
    flow_key_t             key;
    action_t               action;
    logic [15:0]           cookie;
  } flow_cmd_t;

  typedef struct packed {
    logic [FUNC_W-1:0] issuer;
    flow_result_e      result;
    logic [15:0]       cookie;
  } flow_result_rec_t;

endpackage
