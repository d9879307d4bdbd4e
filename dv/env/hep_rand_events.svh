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

  rand int             hold_cycles;
  rand draw_t          kind_draw;
  rand draw_t          traffic_draw;
  rand draw_t          target_draw;
  int                  active_vfs = 1;

  // Set before randomize() to take a given kind and traffic state, counted
  // from VF FLR idle, VF FLR busy, PF FLR idle and so on
  int                  forced_cell = -1;

  event_kind_e         kind;
  traffic_state_e      traffic;
  int                  target;

  constraint kind_c {
    hold_cycles inside {[4:40]};
  }

  function void post_randomize();
    int reset_weight = 1;
    void'($value$plusargs("RESET_WEIGHT=%d", reset_weight));
    kind = event_kind_e'(hep_rand_pick::weighted(kind_draw, '{6, 3, reset_weight, reset_weight, 1,
                                                               reset_weight, 1}));
    traffic = traffic_state_e'(hep_rand_pick::chance(traffic_draw, 1, 1));
    target = hep_rand_pick::uniform(target_draw, 0, active_vfs - 1);
    if (forced_cell >= 0) begin
      kind = event_kind_e'(EVENT_VF_FLR + (forced_cell / 2) % 6);
      traffic = traffic_state_e'(forced_cell % 2);
    end
  endfunction

  function string describe();
    return $sformatf("%s, traffic %s, VF slot %0d", kind.name(), traffic.name(), target);
  endfunction

endclass

// =============================================================================
// Flow command
// =============================================================================

class hep_rand_flow;

  rand int            local_queue;
  rand draw_t         op_draw;
  rand draw_t         window_draw;
  rand draw_t         kind_draw;
  rand draw_t         absent_draw;

  flow_op_e           op;
  bit                 vf_window;
  action_kind_e       kind;
  bit                 absent_function;

  constraint op_c {
    local_queue inside {[0:2]};
  }

  // A VF window names its own function, which always exists
  function void post_randomize();
    op = flow_op_e'(hep_rand_pick::chance(op_draw, 3, 1));
    vf_window = hep_rand_pick::chance(window_draw, 2, 1);
    kind = action_kind_e'(hep_rand_pick::weighted(kind_draw, '{3, 2, 2}));
    absent_function = !vf_window && hep_rand_pick::chance(absent_draw, 8, 1);
  endfunction

endclass

// =============================================================================
// ACL rule
// =============================================================================

class hep_rand_acl;

  rand bit [15:0]     port;
  rand int            local_queue;
  rand draw_t         match_draw;
  rand draw_t         protocol_draw;
  rand draw_t         kind_draw;
  rand draw_t         valid_draw;

  bit                 match_function;
  bit                 match_protocol;
  bit                 match_port;
  bit [7:0]           protocol;
  action_kind_e       kind;
  bit                 valid;

  constraint rule_c {
    port inside {[0:15]};
    local_queue inside {[0:2]};
  }

  // The three match fields together, weighted 4:1, 3:1 and 2:1 for a match,
  // and never all three clear
  function void post_randomize();
    int weights[$];
    int match;
    bit [7:0] protocols[4] = '{8'd1, 8'd6, 8'd17, 8'd58};
    for (int i = 0; i < 8; i++) weights.push_back((i[0] ? 4 : 1) * (i[1] ? 3 : 1) * (i[2] ? 2 : 1));
    match = hep_rand_pick::weighted(match_draw, weights, 32'hFE);
    match_function = match[0];
    match_protocol = match[1];
    match_port = match[2];
    protocol = protocols[hep_rand_pick::uniform(protocol_draw, 0, 3)];
    kind = action_kind_e'(hep_rand_pick::weighted(kind_draw, '{2, 2, 3}));
    valid = !hep_rand_pick::chance(valid_draw, 9, 1);
  endfunction

endclass

// =============================================================================
// Invalidation, mailbox message and counter snapshot
// =============================================================================

class hep_rand_inval;

  // Set before randomize(). A remap needs a scope that holds the function.
  bit                pinned;
  bit                remap;

  rand draw_t        scope_draw;
  inval_scope_e      scope;

  function void post_randomize();
    scope = inval_scope_e'(hep_rand_pick::weighted(scope_draw, '{4, 3, 2, 1},
                                                    remap ? 32'b0111 : '1));
  endfunction

endclass

class hep_rand_message;

  rand bit        from_vf;
  rand bit [63:0] word_0;
  rand bit [63:0] word_1;
  rand bit [63:0] word_2;
  rand bit [63:0] word_3;
  rand draw_t     clear_draw;

  bit [63:0]      words[4];
  bit             clear_after;

  function void post_randomize();
    words = '{word_0, word_1, word_2, word_3};
    clear_after = !hep_rand_pick::chance(clear_draw, 3, 1);
  endfunction

endclass
