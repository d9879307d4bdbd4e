// =============================================================================
// hep_tlp_tx.sv : TLP egress arbitration under credits
// =============================================================================

module hep_tlp_tx
  import hep_pkg::*;
#(
  parameter int JOB_DEPTH = 8
) (
  input  logic                              clk,
  input  logic                              rst_n,
  output logic             [    DATA_W-1:0] pcie_tx_data,
  output logic                              pcie_tx_sop,
  output logic                              pcie_tx_eop,
  output logic             [DW_INDEX_W-1:0] pcie_tx_eop_dw,
  output logic                              pcie_tx_valid,
  input  logic                              pcie_tx_ready,
  input  tx_credit_limit_t                  pcie_tlptx_credit_limit,
  input  logic                              pcie_link_up,
  input  func_ctrl_t                        cfg_func_ctrl,
  output logic             [  NUM_FUNC-1:0] tlptx_cfg_quiesce_ack,
  output logic             [  NUM_FUNC-1:0] tlptx_cfg_reset_ack,
  output logic                              tlptx_cpl_sent_valid,
  output logic             [     TAG_W-1:0] tlptx_cpl_sent_tag,
  output logic                              tlptx_cpl_drop_valid,
  output logic             [     TAG_W-1:0] tlptx_cpl_drop_tag,
  input  logic                              src_tlptx_req_valid    [NUM_EGRESS_SRC],
  input  egress_req_t                       src_tlptx_req          [NUM_EGRESS_SRC],
  output logic                              tlptx_src_req_ready    [NUM_EGRESS_SRC],
  input  logic                              src_tlptx_data_valid   [NUM_EGRESS_SRC],
  input  egress_data_t                      src_tlptx_data         [NUM_EGRESS_SRC],
  output logic                              tlptx_src_data_ready   [NUM_EGRESS_SRC]
);

  localparam int NUM_CLASS = 3;
  localparam int SRC_W = $clog2(NUM_EGRESS_SRC);
  localparam int SLOT_W = $clog2(JOB_DEPTH + 1);
  localparam int HELD_W = 4;
  localparam int LINK_SETTLE = 2;

  // Data credits of the largest write or completion at the worst byte offset
  localparam logic [DATA_CREDIT_W-1:0] DATA_NEED_MAX = DATA_CREDIT_W'((MPS_BYTES_MAX + 3 + 15) / 16);

  typedef enum logic [1:0] {
    CLASS_POSTED     = 2'd0,
    CLASS_NON_POSTED = 2'd1,
    CLASS_COMPLETION = 2'd2
  } tlp_class_e;

  // ===========================================================================
  // Link state and credit limits
  // ===========================================================================

  logic [LINK_SETTLE-1:0] link_up_history_q;
  logic                   link_ready;
  logic                   link_ready_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_history_q <= '0;
    end else begin
      link_up_history_q <= {link_up_history_q[LINK_SETTLE-2:0], pcie_link_up};
    end
  end

  // Limits are taken two cycles after link up, once the registered copies hold
  // values sampled while the link was up.
  assign link_ready      = &link_up_history_q;
  assign link_ready_next = &{link_up_history_q[LINK_SETTLE-2:0], pcie_link_up};

  logic [ HDR_CREDIT_W-1:0] hdr_limit_in    [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] data_limit_in   [NUM_CLASS];
  logic [ HDR_CREDIT_W-1:0] hdr_limit_q     [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] data_limit_q    [NUM_CLASS];
  logic [    NUM_CLASS-1:0] hdr_infinite_q;
  logic [    NUM_CLASS-1:0] data_infinite_q;

  assign hdr_limit_in[CLASS_POSTED]      = pcie_tlptx_credit_limit.ph;
  assign hdr_limit_in[CLASS_NON_POSTED]  = pcie_tlptx_credit_limit.nph;
  assign hdr_limit_in[CLASS_COMPLETION]  = pcie_tlptx_credit_limit.cplh;
  assign data_limit_in[CLASS_POSTED]     = pcie_tlptx_credit_limit.pd;
  assign data_limit_in[CLASS_NON_POSTED] = pcie_tlptx_credit_limit.npd;
  assign data_limit_in[CLASS_COMPLETION] = pcie_tlptx_credit_limit.cpld;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_infinite_q  <= '0;
      data_infinite_q <= '0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        hdr_limit_q[c]  <= '0;
        data_limit_q[c] <= '0;
      end
    end else begin
      hdr_infinite_q <= {
        pcie_tlptx_credit_limit.cplh_inf,
        pcie_tlptx_credit_limit.nph_inf,
        pcie_tlptx_credit_limit.ph_inf
      };
      data_infinite_q <= {
        pcie_tlptx_credit_limit.cpld_inf,
        pcie_tlptx_credit_limit.npd_inf,
        pcie_tlptx_credit_limit.pd_inf
      };
      for (int c = 0; c < NUM_CLASS; c++) begin
        hdr_limit_q[c]  <= hdr_limit_in[c];
        data_limit_q[c] <= data_limit_in[c];
      end
    end
  end

  function automatic logic hdr_fits(logic [HDR_CREDIT_W-1:0] margin);
    return !margin[HDR_CREDIT_W-1] || (margin == HDR_CREDIT_W'(1 << (HDR_CREDIT_W - 1)));
  endfunction

  function automatic logic data_fits(logic [DATA_CREDIT_W-1:0] margin);
    return !margin[DATA_CREDIT_W-1] || (margin == DATA_CREDIT_W'(1 << (DATA_CREDIT_W - 1)));
  endfunction

  // ===========================================================================
  // Source decode
  // ===========================================================================

  // Data credits are ceil((offset + bytes) / 16), kept as the upper bits of
  // the byte count and a carry of 0 to 2 from its low bits and the offset
  tlp_class_e                      src_class    [NUM_EGRESS_SRC];
  logic       [ DATA_CREDIT_W-1:0] src_data_need[NUM_EGRESS_SRC];
  logic       [               1:0] src_carry    [NUM_EGRESS_SRC];
  logic       [ DATA_CREDIT_W-1:0] src_upper    [NUM_EGRESS_SRC];
  logic       [NUM_EGRESS_SRC-1:0] src_has_data;

  always_comb begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      logic [1:0] offset;
      logic [4:0] low;

      case (src_tlptx_req[s].kind)
        EG_MEM_RD:        src_class[s] = CLASS_NON_POSTED;
        EG_CPL, EG_CPL_D: src_class[s] = CLASS_COMPLETION;
        default:          src_class[s] = CLASS_POSTED;
      endcase

      offset = (src_tlptx_req[s].kind == EG_CPL_D) ? src_tlptx_req[s].cpl_lower_addr[1:0] :
                                                     src_tlptx_req[s].addr[1:0];
      src_has_data[s] = (src_tlptx_req[s].kind == EG_MEM_WR) || (src_tlptx_req[s].kind == EG_CPL_D);
      if (src_has_data[s]) begin
        src_data_need[s] = DATA_CREDIT_W'((src_tlptx_req[s].byte_count + BYTE_COUNT_W'(offset) +
                                           BYTE_COUNT_W'(15)) >> 4);
      end else begin
        src_data_need[s] = '0;
      end
      low = 5'(src_tlptx_req[s].byte_count[3:0]) + 5'(offset);
      src_carry[s] = !src_has_data[s] ? 2'd0 : (low == '0) ? 2'd0 : (low > 5'd16) ? 2'd2 : 2'd1;
      src_upper[s] = src_has_data[s] ?
          DATA_CREDIT_W'(src_tlptx_req[s].byte_count[BYTE_COUNT_W-1:4]) : '0;
    end
  end

  // ===========================================================================
  // Registered view of the requests
  // ===========================================================================

  // The grant is chosen from requests seen in the cycle before, because a
  // source holds its request until it is taken. A request presented in cycle t
  // and not taken then is therefore still presented in cycle t + 1, and the
  // inputs reach only these registers and the accepted stage.
  logic       [NUM_EGRESS_SRC-1:0] grant_q;
  logic       [         SRC_W-1:0] grant_index_q;
  logic                            grant_valid_q;
  logic                            grant_blind_q;
  logic       [ DATA_CREDIT_W-1:0] grant_need_q;
  logic                            arb_accept;
  logic       [         SRC_W-1:0] arb_index;
  logic       [     NUM_CLASS-1:0] arb_class_taken;
  logic       [               1:0] arb_carry;
  logic       [ DATA_CREDIT_W-1:0] arb_upper;
  logic       [ DATA_CREDIT_W-1:0] arb_view_need;
  egress_req_t                     arb_req;

  logic       [NUM_EGRESS_SRC-1:0] view_valid_q;
  logic       [NUM_EGRESS_SRC-1:0] withdraw_q;
  logic       [NUM_EGRESS_SRC-1:0] src_blocked_read;
  tlp_class_e                      view_class_q    [NUM_EGRESS_SRC];
  logic       [NUM_EGRESS_SRC-1:0] view_has_data_q;
  logic       [ DATA_CREDIT_W-1:0] view_need_q     [NUM_EGRESS_SRC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_valid_q <= '0;
    end else begin
      for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
        view_valid_q[s] <= src_tlptx_req_valid[s] && !grant_q[s] && !withdraw_q[s] &&
                           !src_blocked_read[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      view_class_q[s]    <= src_class[s];
      view_has_data_q[s] <= src_has_data[s];
      view_need_q[s]     <= src_data_need[s];
    end
  end

  // ===========================================================================
  // Reads of blocked functions
  // ===========================================================================

  // A read of a function with quiesce_req set or Bus Master Enable clear is
  // taken and dropped, using no credit and no slot, so the function reaches
  // its quiesce point even while the host holds back non-posted credits. The
  // function state is registered before the decode by request function, and
  // a blocked read never enters the view, which keeps all of this off the
  // grant and the room. One read is dropped a cycle, round robin.
  //
  // The round-robin pointer follows the registered pick, a cycle late, to
  // keep the pick's decode of the request inputs off the pointer. The source
  // just picked is left out of the next pick, which keeps the order fair.
  localparam int FUNC_SPACE = 1 << FUNC_W;

  logic [    FUNC_SPACE-1:0] func_blocked_q;
  logic [NUM_EGRESS_SRC-1:0] withdraw_wait;
  logic [NUM_EGRESS_SRC-1:0] withdraw_above;
  logic [NUM_EGRESS_SRC-1:0] withdraw_pick;
  logic [NUM_EGRESS_SRC-1:0] withdraw_upto_q;
  logic [NUM_EGRESS_SRC-1:0] withdraw_taken;
  logic [         TAG_W-1:0] withdraw_tag;
  logic                      stage_drop;
  logic                      framer_valid;
  logic                      nph_return_q;
  logic                      notice_hold_q;
  logic                      notice_hold_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_blocked_q <= '0;
    end else begin
      func_blocked_q <= {(FUNC_SPACE - NUM_FUNC)'(0),
                         cfg_func_ctrl.quiesce_req | ~cfg_func_ctrl.bus_master};
    end
  end

  // A granted source is taken by its grant, even when a withdrawal was
  // picked for it in the same cycle
  always_comb begin
    withdraw_tag = '0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      src_blocked_read[s] = (src_tlptx_req[s].kind == EG_MEM_RD) &&
                            func_blocked_q[src_tlptx_req[s].func];
      withdraw_wait[s]    = src_tlptx_req_valid[s] && src_blocked_read[s] && !grant_q[s] &&
                            !withdraw_q[s];
      withdraw_taken[s]   = withdraw_q[s] && src_tlptx_req_valid[s] && !grant_q[s];
      withdraw_tag       |= withdraw_taken[s] ? src_tlptx_req[s].tag : '0;
    end
  end

  assign withdraw_above = withdraw_wait & ~withdraw_upto_q;
  assign withdraw_pick  = (withdraw_above != '0) ? (withdraw_above & (~withdraw_above + 1'b1)) :
                                                   (withdraw_wait & (~withdraw_wait + 1'b1));

  // No withdrawal is picked while a drop notice may sit in the hold in the
  // next cycle, so the hold never has to take a second notice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdraw_q      <= '0;
      withdraw_upto_q <= '1;
    end else begin
      withdraw_q <= notice_hold_next ? '0 : withdraw_pick;
      if (withdraw_q != '0) begin
        withdraw_upto_q <= withdraw_q | (withdraw_q - 1'b1);
      end
    end
  end

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  // tlptx_src_req_ready is the grant register or a withdrawal. The grant
  // already holds the link state of the cycle before, so a request can still
  // be taken in the cycle in which pcie_link_up falls, and none after it.
  logic [   SLOT_W-1:0] slot_count_q;
  logic                 framer_arb_slot_free;
  logic [NUM_CLASS-1:0] view_taken;

  always_comb begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      tlptx_src_req_ready[s] = grant_q[s] || withdraw_q[s];
    end
  end

  assign arb_index = grant_index_q;

  // The request taken, as AND-OR over the one-hot grant, because the inputs
  // leave this cycle little time before the room update. Its need comes from
  // the inputs on a blind grant and from the view otherwise.
  always_comb begin
    arb_accept      = 1'b0;
    arb_class_taken = '0;
    arb_carry       = '0;
    arb_upper       = '0;
    arb_view_need   = '0;
    arb_req         = '0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      logic taken;
      taken = grant_q[s] && src_tlptx_req_valid[s];
      arb_accept |= taken;
      for (int c = 0; c < NUM_CLASS; c++) begin
        arb_class_taken[c] |= taken && (src_class[s] == tlp_class_e'(c));
      end
      arb_carry     |= (grant_q[s] && grant_blind_q) ? src_carry[s] : '0;
      arb_upper     |= (grant_q[s] && grant_blind_q) ? src_upper[s] : '0;
      arb_view_need |= (grant_q[s] && !grant_blind_q) ? view_need_q[s] : '0;
      arb_req       |= grant_q[s] ? src_tlptx_req[s] : '0;
    end
  end

  // A granted request that was in view is certain to be taken. A blind grant
  // may or may not be, so the next grant assumes that it takes the largest
  // request of every class. Both are registered with the grant, as the class
  // taken and the source taken in view.
  logic [NUM_EGRESS_SRC-1:0] view_grant_q;
  logic [     NUM_CLASS-1:0] view_taken_q;

  assign view_taken = view_taken_q;

  // ===========================================================================
  // Available credits per class
  // ===========================================================================

  // room holds (limit - consumed) modulo the field size, for the limits now
  // registered. It takes the limit's growth and the need of an acceptance in
  // one sum. A request taken on a blind grant was never in view, so its need
  // comes from the inputs as its upper bits and its carry.
  logic [ HDR_CREDIT_W-1:0] hdr_room_q  [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] data_room_q [NUM_CLASS];
  logic [    NUM_CLASS-1:0] class_taken;
  logic [DATA_CREDIT_W-1:0] taken_upper;
  logic [DATA_CREDIT_W-1:0] taken_carry;

  assign taken_upper = arb_upper | arb_view_need;
  assign taken_carry = DATA_CREDIT_W'(arb_carry);

  assign class_taken = arb_class_taken;

  // Header credit of a read dropped at the accepted stage, from a flop
  logic [HDR_CREDIT_W-1:0] hdr_room_back[NUM_CLASS];

  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      hdr_room_back[c] = hdr_room_q[c];
    end
    hdr_room_back[CLASS_NON_POSTED] = hdr_room_q[CLASS_NON_POSTED] + HDR_CREDIT_W'(nph_return_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        hdr_room_q[c]  <= '0;
        data_room_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (!link_ready) begin
          hdr_room_q[c]  <= hdr_limit_in[c];
          data_room_q[c] <= data_limit_in[c];
        end else if (class_taken[c]) begin
          hdr_room_q[c] <= hdr_room_back[c] + hdr_limit_in[c] - hdr_limit_q[c] - HDR_CREDIT_W'(1);
          data_room_q[c] <= data_room_q[c] + data_limit_in[c] - data_limit_q[c] - taken_upper -
              taken_carry;
        end else begin
          hdr_room_q[c]  <= hdr_room_back[c] + hdr_limit_in[c] - hdr_limit_q[c];
          data_room_q[c] <= data_room_q[c] + data_limit_in[c] - data_limit_q[c];
        end
      end
    end
  end

  // ===========================================================================
  // Credits of the next cycle
  // ===========================================================================

  // Next cycle's grant is checked against this cycle's room less this cycle's
  // acceptance as the view gives it, which leaves out this cycle's growth of
  // the limits. While the link settles the room holds the registered limits,
  // and a grant is made only in the last cycle of that, so the room needs no
  // link state here. Each class has two cases, with and without an acceptance of
  // its own, and the view picks one only after the compares.
  logic [DATA_CREDIT_W-1:0] room_base   [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] room_taken  [NUM_CLASS] [2];
  logic [    NUM_CLASS-1:0] hdr_next_ok;
  logic [    NUM_CLASS-1:0] room_any_ok;


  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      logic [HDR_CREDIT_W-1:0] hdr_base;
      logic [HDR_CREDIT_W-1:0] hdr_taken;
      logic [             1:0] any_fits;

      hdr_base         = hdr_room_q[c];
      hdr_taken        = view_taken[c] ? HDR_CREDIT_W'(2) : HDR_CREDIT_W'(1);
      room_base[c]     = data_room_q[c];
      room_taken[c][0] = '0;
      room_taken[c][1] = grant_need_q;

      hdr_next_ok[c]   = hdr_infinite_q[c] || hdr_fits(hdr_base - hdr_taken);

      // Room for any request of the class, for a grant made before its
      // request is seen
      for (int t = 0; t < 2; t++) begin
        any_fits[t] = data_fits(room_base[c] - room_taken[c][t] - DATA_NEED_MAX);
      end
      room_any_ok[c] = hdr_next_ok[c] && ((c == int'(CLASS_NON_POSTED)) || data_infinite_q[c] ||
                       any_fits[view_taken[c]]);
    end
  end

  // ===========================================================================
  // Next grant
  // ===========================================================================

  // A source just taken has no request in view, so it is granted blind when
  // nothing else waits and every class has room for the largest request. A
  // single source then keeps one acceptance per cycle.
  logic       [        SLOT_W-1:0] slot_next;
  logic       [        SLOT_W-1:0] slot_view;
  logic                            open_view;
  logic       [NUM_EGRESS_SRC-1:0] src_eligible;
  logic       [NUM_EGRESS_SRC-1:0] arb_last_upto_q;
  logic       [NUM_EGRESS_SRC-1:0] grant_upto;
  logic       [NUM_EGRESS_SRC-1:0] arb_upto;
  logic       [ DATA_CREDIT_W-1:0] pick_need;
  tlp_class_e                      pick_class;
  logic       [NUM_EGRESS_SRC-1:0] arb_above;
  logic       [NUM_EGRESS_SRC-1:0] arb_pick_above;
  logic       [NUM_EGRESS_SRC-1:0] arb_pick_any;
  logic       [NUM_EGRESS_SRC-1:0] arb_pick;
  logic                            arb_found;
  logic       [         SRC_W-1:0] arb_next_index;
  logic                            blind_ok;

  // A blind grant counts as taking a slot, and a slot that the framer frees
  // in this cycle is counted from the next, to keep pcie_tx_ready off the
  // grant
  assign slot_next = slot_count_q - SLOT_W'(arb_accept) + SLOT_W'(framer_arb_slot_free) +
                     SLOT_W'(stage_drop);
  assign slot_view = slot_count_q - SLOT_W'(grant_valid_q);
  assign open_view = (slot_view != '0);

  // Data rooms are padded to four classes, so the class indexes them
  always_comb begin
    logic [NUM_CLASS*2-1:0] fits     [NUM_EGRESS_SRC];
    logic [            3:0] hdr_view;
    logic [            3:0] data_view[NUM_EGRESS_SRC];

    hdr_view = {1'b0, hdr_next_ok};
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      logic waiting;

      // Non-posted requests carry no data
      fits[s] = '1;
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (c != int'(CLASS_NON_POSTED)) begin
          for (int t = 0; t < 2; t++) begin
            fits[s][c*2+t] = data_fits(room_base[c] - room_taken[c][t] - view_need_q[s]);
          end
        end
      end
      data_view[s] = '0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        data_view[s][c] = !view_has_data_q[s] || data_infinite_q[c] ||
                          fits[s][c*2+int'(view_taken[c])];
      end

      waiting = view_valid_q[s] && !view_grant_q[s];
      src_eligible[s] = waiting && hdr_view[2'(view_class_q[s])] && data_view[s][2'(view_class_q[s])] &&
                        open_view;
    end
  end

  // Round robin from the source after the last one taken: the eligible
  // sources above the pointer first, then all, each lowest first. Both
  // lowest picks are formed at once and chosen last.
  assign grant_upto     = grant_q | (grant_q - 1'b1);
  assign arb_upto       = grant_valid_q ? grant_upto : arb_last_upto_q;
  assign arb_above      = src_eligible & ~arb_upto;
  assign arb_pick_above = arb_above & (~arb_above + 1'b1);
  assign arb_pick_any   = src_eligible & (~src_eligible + 1'b1);
  assign arb_pick       = (arb_above != '0) ? arb_pick_above : arb_pick_any;
  assign arb_found      = (src_eligible != '0);

  // Index, need and class of the pick, as AND-OR over its one-hot
  always_comb begin
    arb_next_index = '0;
    pick_need      = '0;
    pick_class     = CLASS_POSTED;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      arb_next_index |= arb_pick[s] ? SRC_W'(s) : '0;
      pick_need |= arb_pick[s] ? view_need_q[s] : '0;
      pick_class = tlp_class_e'(pick_class | (arb_pick[s] ? view_class_q[s] : CLASS_POSTED));
    end
  end

  // The raw link state and the acceptance of this cycle enter last
  assign blind_ok = arb_accept && (&room_any_ok) && open_view;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q         <= '0;
      grant_index_q   <= '0;
      grant_valid_q   <= 1'b0;
      grant_blind_q   <= 1'b0;
      arb_last_upto_q <= '1;
      grant_need_q    <= '0;
      view_grant_q    <= '0;
      view_taken_q    <= '0;
    end else begin
      grant_valid_q <= link_ready_next && (arb_found || blind_ok);
      grant_blind_q <= link_ready_next && !arb_found && blind_ok;
      if (!link_ready_next) begin
        grant_q <= '0;
      end else if (arb_found) begin
        grant_q <= arb_pick;
      end else if (blind_ok) begin
        grant_q <= grant_q;
      end else begin
        grant_q <= '0;
      end
      view_grant_q <= (link_ready_next && arb_found) ? arb_pick : '0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        view_taken_q[c] <= link_ready_next &&
            (arb_found ? (pick_class == tlp_class_e'(c)) : blind_ok);
      end
      if (arb_found) begin
        grant_index_q <= arb_next_index;
        grant_need_q  <= pick_need;
      end else begin
        grant_need_q <= DATA_NEED_MAX;
      end
      if (arb_accept) begin
        arb_last_upto_q <= grant_upto;
      end
    end
  end

  // ===========================================================================
  // Accepted request
  // ===========================================================================

  logic                    arb_framer_valid_s1;
  egress_req_t             arb_framer_req_s1;
  logic        [SRC_W-1:0] arb_framer_src_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_framer_valid_s1 <= 1'b0;
    end else begin
      arb_framer_valid_s1 <= arb_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_accept) begin
      arb_framer_req_s1 <= arb_req;
      arb_framer_src_s1 <= arb_index;
    end
  end

  // Slots cover the accepted stage and the job queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= SLOT_W'(JOB_DEPTH);
    end else begin
      slot_count_q <= slot_next;
    end
  end

  // ===========================================================================
  // Reads of blocked functions at the accepted stage
  // ===========================================================================

  // Every accepted read is checked again here, which catches the read taken
  // on a blind grant or granted from a view older than the block. It is
  // dropped instead of framed, its slot is freed at once and its header
  // credit one cycle later.
  assign stage_drop   = arb_framer_valid_s1 && (arb_framer_req_s1.kind == EG_MEM_RD) &&
                        func_blocked_q[arb_framer_req_s1.func];
  assign framer_valid = arb_framer_valid_s1 && !stage_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nph_return_q <= 1'b0;
    end else begin
      nph_return_q <= stage_drop;
    end
  end

  // ===========================================================================
  // Drop notices
  // ===========================================================================

  // A withdrawal has the notice register first, then the hold, then a drop
  // at the accepted stage. The hold keeps the one notice left over, and the
  // withdrawal pick is stopped whenever it could fill in the next cycle.
  logic [ TAG_W-1:0] notice_hold_tag_q;
  logic [FUNC_W-1:0] notice_hold_func_q;
  logic              withdraw_now;

  assign withdraw_now     = (withdraw_taken != '0);
  assign notice_hold_next = stage_drop && (notice_hold_q || (withdraw_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlptx_cpl_drop_valid <= 1'b0;
      notice_hold_q        <= 1'b0;
    end else begin
      tlptx_cpl_drop_valid <= withdraw_now || notice_hold_q || stage_drop;
      notice_hold_q        <= stage_drop && (withdraw_now || notice_hold_q);
    end
  end

  always_ff @(posedge clk) begin
    if (withdraw_now) begin
      tlptx_cpl_drop_tag <= withdraw_tag;
    end else if (notice_hold_q) begin
      tlptx_cpl_drop_tag <= notice_hold_tag_q;
    end else if (stage_drop) begin
      tlptx_cpl_drop_tag <= arb_framer_req_s1.tag;
    end
    if (stage_drop) begin
      notice_hold_tag_q  <= arb_framer_req_s1.tag;
      notice_hold_func_q <= arb_framer_req_s1.func;
    end
  end

  // ===========================================================================
  // Framer
  // ===========================================================================

  logic              framer_retire_valid;
  logic [FUNC_W-1:0] framer_retire_func;
  logic              framer_retire_counted;

  hep_tlp_tx_framer #(
    .JOB_DEPTH(JOB_DEPTH)
  ) u_framer (
    .clk                  (clk),
    .rst_n                (rst_n),
    .arb_framer_valid_s1  (framer_valid),
    .arb_framer_req_s1    (arb_framer_req_s1),
    .arb_framer_src_s1    (arb_framer_src_s1),
    .cfg_framer_bus       (cfg_func_ctrl.bus),
    .framer_arb_slot_free (framer_arb_slot_free),
    .src_tlptx_data_valid (src_tlptx_data_valid),
    .src_tlptx_data       (src_tlptx_data),
    .tlptx_src_data_ready (tlptx_src_data_ready),
    .pcie_tx_data         (pcie_tx_data),
    .pcie_tx_sop          (pcie_tx_sop),
    .pcie_tx_eop          (pcie_tx_eop),
    .pcie_tx_eop_dw       (pcie_tx_eop_dw),
    .pcie_tx_valid        (pcie_tx_valid),
    .pcie_tx_ready        (pcie_tx_ready),
    .framer_retire_valid  (framer_retire_valid),
    .framer_retire_func   (framer_retire_func),
    .framer_retire_counted(framer_retire_counted)
  );

  // ===========================================================================
  // Read sent notice
  // ===========================================================================

  // The header beat holds fmt and type in byte 0 and the tag in byte 6
  logic sent_read;

  assign sent_read = pcie_tx_valid && pcie_tx_ready && pcie_tx_sop &&
                     (pcie_tx_data[7:0] inside {TLP_MRD32, TLP_MRD64});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlptx_cpl_sent_valid <= 1'b0;
    end else begin
      tlptx_cpl_sent_valid <= sent_read;
    end
  end

  always_ff @(posedge clk) begin
    if (sent_read) begin
      tlptx_cpl_sent_tag <= pcie_tx_data[48+:TAG_W];
    end
  end

  // ===========================================================================
  // Quiesce and reset acknowledge
  // ===========================================================================

  // Completions are exempt from the quiesce point, so only requests and
  // messages count as held. A function is also held while any source presents
  // one of its requests, which keeps the acknowledge low until that request
  // has been accepted and has left.
  logic [       HELD_W-1:0] held_count_q   [NUM_FUNC];
  logic [(1 << FUNC_W)-1:0] held_presented;
  logic [     NUM_FUNC-1:0] held_any;

  always_comb begin
    held_presented = '0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      if (src_tlptx_req_valid[s] && (src_tlptx_req[s].kind inside {EG_MEM_RD, EG_MEM_WR, EG_MSG}))
      begin
        held_presented[src_tlptx_req[s].func] = 1'b1;
      end
    end
    if (arb_framer_valid_s1 && (arb_framer_req_s1.kind inside {EG_MEM_RD, EG_MEM_WR, EG_MSG})) begin
      held_presented[arb_framer_req_s1.func] = 1'b1;
    end
    if (notice_hold_q) begin
      held_presented[notice_hold_func_q] = 1'b1;
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      held_any[f] = held_presented[f] || (held_count_q[f] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        held_count_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        logic up;
        logic down;
        up = framer_valid && (arb_framer_req_s1.func == FUNC_W'(f)) &&
             (arb_framer_req_s1.kind inside {EG_MEM_RD, EG_MEM_WR, EG_MSG});
        down = framer_retire_valid && framer_retire_counted && (framer_retire_func == FUNC_W'(f));
        if (up != down) begin
          held_count_q[f] <= up ? held_count_q[f] + 1'b1 : held_count_q[f] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlptx_cfg_quiesce_ack <= '0;
      tlptx_cfg_reset_ack   <= '0;
    end else begin
      // Once given, the ack holds: the units have stopped the function, and a
      // request of it that still arrives is refused by the checker's rule
      tlptx_cfg_quiesce_ack <= cfg_func_ctrl.quiesce_req & (tlptx_cfg_quiesce_ack | ~held_any);
      tlptx_cfg_reset_ack   <= cfg_func_ctrl.reset_req & ~held_any;
    end
  end

endmodule
