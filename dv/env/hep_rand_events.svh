// =============================================================================
// hep_rand_events.svh : random resets, commands and messages of a run
// =============================================================================

typedef enum int {
  EVENT_NONE,
  EVENT_VF_FLR,
  EVENT_PF_FLR,
  EVENT_HOT_RESET,
  EVENT_RST_N,
  EVENT_VF_ENABLE_CYCLE,
  EVENT_NUMVFS_WRITE
} event_kind_e;

typedef enum int {
  TRAFFIC_IDLE,
  TRAFFIC_BUSY
} traffic_state_e;

typedef enum int {
  INVAL_PAGE,
  INVAL_RANGE,
  INVAL_FUNCTION,
  INVAL_NO_FUNCTION
} inval_scope_e;

// =============================================================================
// Reset or mode change between two epochs
// =============================================================================

class hep_rand_event;

  rand event_kind_e    kind;
  rand traffic_state_e traffic;
  rand int             target;
  rand int             hold_cycles;
  int                  active_vfs = 1;

  constraint kind_c {
    kind dist {EVENT_NONE := 6, EVENT_VF_FLR := 3, EVENT_PF_FLR := 1, EVENT_HOT_RESET := 1,
               EVENT_RST_N := 1, EVENT_VF_ENABLE_CYCLE := 1, EVENT_NUMVFS_WRITE := 1};
    traffic dist {TRAFFIC_IDLE := 1, TRAFFIC_BUSY := 1};
    target inside {[0:active_vfs - 1]};
    hold_cycles inside {[4:40]};
  }

  function string describe();
    return $sformatf("%s, traffic %s, VF slot %0d", kind.name(), traffic.name(), target);
  endfunction

endclass

// =============================================================================
// Flow command
// =============================================================================

class hep_rand_flow;

  rand flow_op_e      op;
  rand bit            vf_window;
  rand action_kind_e  kind;
  rand int            local_queue;
  rand bit            absent_function;

  constraint op_c {
    op dist {FLOW_OP_INSERT := 3, FLOW_OP_DELETE := 1};
    vf_window dist {0 := 2, 1 := 1};
    kind dist {ACT_DELIVER := 3, ACT_FORWARD := 2, ACT_DROP := 2};
    local_queue inside {[0:2]};
    absent_function dist {0 := 30, 1 := 1};
    if (vf_window) !absent_function;
  }

endclass

// =============================================================================
// ACL rule
// =============================================================================

class hep_rand_acl;

  rand bit            match_function;
  rand bit            match_protocol;
  rand bit            match_port;
  rand bit [7:0]      protocol;
  rand bit [15:0]     port;
  rand action_kind_e  kind;
  rand int            local_queue;
  rand bit            valid;

  constraint rule_c {
    match_function dist {1 := 4, 0 := 1};
    match_protocol dist {1 := 3, 0 := 1};
    match_port dist {1 := 2, 0 := 1};
    protocol inside {8'd1, 8'd6, 8'd17, 8'd58};
    port inside {[0:15]};
    kind dist {ACT_DELIVER := 2, ACT_FORWARD := 2, ACT_DROP := 3};
    local_queue inside {[0:2]};
    valid dist {1 := 9, 0 := 1};
    match_function || match_protocol || match_port;
  }

endclass

// =============================================================================
// Invalidation, mailbox message and counter snapshot
// =============================================================================

class hep_rand_inval;

  rand inval_scope_e scope;
  rand bit           pinned;
  rand bit           remap;

  constraint scope_c {
    scope dist {INVAL_PAGE := 4, INVAL_RANGE := 3, INVAL_FUNCTION := 2, INVAL_NO_FUNCTION := 1};
    pinned dist {0 := 1, 1 := 1};
    if (pinned || scope == INVAL_NO_FUNCTION) !remap;
  }

endclass

class hep_rand_message;

  rand bit        from_vf;
  rand bit [63:0] words[4];
  rand bit        clear_after;

  constraint message_c {
    clear_after dist {1 := 3, 0 := 1};
  }

endclass
