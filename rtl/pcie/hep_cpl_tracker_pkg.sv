// =============================================================================
// hep_cpl_tracker_pkg.sv : completion tracker tag state
// =============================================================================

package hep_cpl_tracker_pkg;
  import hep_pkg::*;

  localparam int CPL_BYTES_W = 10;
  localparam int CPL_PAIR_SLOTS = READ_LINES_MAX / 2;
  localparam int CPL_SLOT_W = $clog2(CPL_PAIR_SLOTS);

  typedef struct packed {
    logic                    allocated;
    logic                    expecting;
    logic                    sent;
    logic                    started;
    logic                    done_sent;
    logic                    orphan;
    logic                    released;
    logic                    finishing;
    logic                    deferred;
    cpl_client_e             client;
    logic [FUNC_W-1:0]       func;
    logic [READ_LINES_W-1:0] lines;
    logic [CPL_BYTES_W-1:0]  total;
    logic [CPL_BYTES_W-1:0]  received;
    logic [6:0]              start_low;
    read_status_e            status;
  } cpl_tag_state_t;

  // Lowest set bit of a tag vector, by groups of eight so that no priority
  // chain runs the whole vector. The top bit of the result is set when any
  // bit is.
  localparam int FIRST_GROUPS = NUM_TAGS / 8;

  function automatic logic [TAG_INDEX_W:0] first_set(logic [NUM_TAGS-1:0] bits);
    logic [FIRST_GROUPS-1:0] group_any;
    logic [             2:0] group_first[FIRST_GROUPS];
    logic [ TAG_INDEX_W-4:0] group;
    for (int g = 0; g < FIRST_GROUPS; g++) begin
      group_any[g]   = |bits[g*8+:8];
      group_first[g] = '0;
      for (int b = 7; b >= 0; b--) begin
        if (bits[g*8+b]) group_first[g] = 3'(b);
      end
    end
    group = '0;
    for (int g = FIRST_GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) group = (TAG_INDEX_W - 3)'(g);
    end
    return {|group_any, group, group_first[group]};
  endfunction

  // Next tag to offer from a vector of waiting tags: the lowest other than
  // the one on offer, or that one again when no other waits. The offer then
  // never stays on a tag that has just been served while others wait.
  function automatic logic [TAG_INDEX_W:0] next_pick(logic [NUM_TAGS-1:0] bits, logic offered,
                                                     logic [TAG_INDEX_W-1:0] offer);
    logic [TAG_INDEX_W:0] others;
    others = first_set(bits & ~(offered ? NUM_TAGS'(1) << offer : '0));
    return others[TAG_INDEX_W] ? others : first_set(bits);
  endfunction

endpackage
