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

  logic [ HDR_CREDIT_W-1:0] hdr_limit_q      [NUM_CLASS];
  logic [ HDR_CREDIT_W-1:0] hdr_limit_prev_q [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] data_limit_q     [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] data_limit_prev_q[NUM_CLASS];
  logic [    NUM_CLASS-1:0] hdr_infinite_q;
  logic [    NUM_CLASS-1:0] data_infinite_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_infinite_q  <= '0;
      data_infinite_q <= '0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        hdr_limit_q[c]       <= '0;
        hdr_limit_prev_q[c]  <= '0;
        data_limit_q[c]      <= '0;
        data_limit_prev_q[c] <= '0;
      end
    end else begin
      hdr_limit_q[CLASS_POSTED] <= pcie_tlptx_credit_limit.ph;
      hdr_limit_q[CLASS_NON_POSTED] <= pcie_tlptx_credit_limit.nph;
      hdr_limit_q[CLASS_COMPLETION] <= pcie_tlptx_credit_limit.cplh;
      data_limit_q[CLASS_POSTED] <= pcie_tlptx_credit_limit.pd;
      data_limit_q[CLASS_NON_POSTED] <= pcie_tlptx_credit_limit.npd;
      data_limit_q[CLASS_COMPLETION] <= pcie_tlptx_credit_limit.cpld;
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
        hdr_limit_prev_q[c]  <= hdr_limit_q[c];
        data_limit_prev_q[c] <= data_limit_q[c];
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

  tlp_class_e                     src_class    [NUM_EGRESS_SRC];
  logic       [DATA_CREDIT_W-1:0] src_data_need[NUM_EGRESS_SRC];

  always_comb begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      logic [1:0] offset;

      case (src_tlptx_req[s].kind)
        EG_MEM_RD:        src_class[s] = CLASS_NON_POSTED;
        EG_CPL, EG_CPL_D: src_class[s] = CLASS_COMPLETION;
        default:          src_class[s] = CLASS_POSTED;
      endcase

      // Data credits are ceil((offset + bytes) / 16)
      offset = (src_tlptx_req[s].kind == EG_CPL_D) ? src_tlptx_req[s].cpl_lower_addr[1:0] :
                                                     src_tlptx_req[s].addr[1:0];
      if (src_tlptx_req[s].kind == EG_MEM_WR || src_tlptx_req[s].kind == EG_CPL_D) begin
        src_data_need[s] = DATA_CREDIT_W'((src_tlptx_req[s].byte_count + BYTE_COUNT_W'(offset) +
                                           BYTE_COUNT_W'(15)) >> 4);
      end else begin
        src_data_need[s] = '0;
      end
    end
  end

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  // The grant of each cycle is chosen in the cycle before, from the requests
  // then presented, so tlptx_src_req_ready is a register gated by the link
  // alone. This relies on every source holding its request until it is taken.
  logic       [NUM_EGRESS_SRC-1:0] grant_q;
  logic       [         SRC_W-1:0] grant_index_q;
  logic                            grant_valid_q;
  logic                            grant_blind_q;
  logic       [ DATA_CREDIT_W-1:0] grant_need;
  logic                            arb_accept;
  logic       [         SRC_W-1:0] arb_index;
  tlp_class_e                      arb_class;
  logic       [ DATA_CREDIT_W-1:0] arb_need;
  logic       [        SLOT_W-1:0] slot_count_q;
  logic                            framer_arb_slot_free;

  // The raw link state gates the grant, so nothing issues in the cycle it falls
  always_comb begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      tlptx_src_req_ready[s] = grant_q[s] && pcie_link_up;
    end
  end

  assign arb_index  = grant_index_q;
  assign arb_accept = grant_valid_q && pcie_link_up && src_tlptx_req_valid[arb_index];
  assign arb_class  = src_class[arb_index];
  assign arb_need   = src_data_need[arb_index];

  // ===========================================================================
  // Available credits per class
  // ===========================================================================

  // avail holds (limit_prev - consumed) modulo the field size, and each cycle
  // adds the limit's growth.
  logic [ HDR_CREDIT_W-1:0] hdr_avail_q [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] data_avail_q[NUM_CLASS];
  logic [ HDR_CREDIT_W-1:0] hdr_grown   [NUM_CLASS];
  logic [DATA_CREDIT_W-1:0] data_grown  [NUM_CLASS];
  logic [    NUM_CLASS-1:0] class_taken;

  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      hdr_grown[c]   = hdr_avail_q[c] + (hdr_limit_q[c] - hdr_limit_prev_q[c]);
      data_grown[c]  = data_avail_q[c] + (data_limit_q[c] - data_limit_prev_q[c]);
      class_taken[c] = arb_accept && (arb_class == tlp_class_e'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        hdr_avail_q[c]  <= '0;
        data_avail_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (!link_ready) begin
          hdr_avail_q[c]  <= hdr_limit_q[c];
          data_avail_q[c] <= data_limit_q[c];
        end else if (class_taken[c]) begin
          hdr_avail_q[c]  <= hdr_grown[c] - HDR_CREDIT_W'(1);
          data_avail_q[c] <= data_grown[c] - arb_need;
        end else begin
          hdr_avail_q[c]  <= hdr_grown[c];
          data_avail_q[c] <= data_grown[c];
        end
      end
    end
  end

  // ===========================================================================
  // Credits of the next cycle
  // ===========================================================================

  // Next cycle's grant is checked against next cycle's credits. Each class
  // has two cases, with and without an acceptance of its own in this cycle,
  // and the acceptance picks one only after the compares. The data of that
  // acceptance is taken at its registered bound, which keeps the request
  // decode off this path.
  logic [DATA_CREDIT_W-1:0] room_next   [NUM_CLASS][2];
  logic [DATA_CREDIT_W-1:0] room_less   [NUM_CLASS][2] [3];
  logic                     room_valid  [NUM_CLASS][2] [3];
  logic [    NUM_CLASS-1:0] hdr_next_ok;
  logic [    NUM_CLASS-1:0] room_any_ok;

  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      logic [HDR_CREDIT_W-1:0] hdr_room [2];
      logic [             1:0] any_fits;

      if (!link_ready) begin
        hdr_room[0]     = hdr_limit_q[c];
        hdr_room[1]     = hdr_limit_q[c];
        room_next[c][0] = data_limit_q[c];
        room_next[c][1] = data_limit_q[c];
      end else begin
        hdr_room[0]     = hdr_grown[c];
        hdr_room[1]     = hdr_grown[c] - HDR_CREDIT_W'(1);
        room_next[c][0] = data_grown[c];
        room_next[c][1] = data_grown[c] - grant_need;
      end

      hdr_next_ok[c] = hdr_infinite_q[c] || hdr_fits(hdr_room[class_taken[c]] - HDR_CREDIT_W'(1));

      // Room for any request of the class, for a grant made before its
      // request is seen
      for (int t = 0; t < 2; t++) begin
        any_fits[t] = data_fits(room_next[c][t] - DATA_NEED_MAX);
      end

      // Room less each carry of the need, and whether it is still a count
      for (int t = 0; t < 2; t++) begin
        for (int k = 0; k < 3; k++) begin
          room_less[c][t][k]  = room_next[c][t] - DATA_CREDIT_W'(k);
          room_valid[c][t][k] = data_fits(room_less[c][t][k]);
        end
      end
      room_any_ok[c] = hdr_next_ok[c] && ((c == int'(CLASS_NON_POSTED)) || data_infinite_q[c] ||
                       any_fits[class_taken[c]]);
    end
  end

  // ===========================================================================
  // Next grant
  // ===========================================================================

  // A source just taken has no request in view, so it is granted blind when
  // nothing else waits and every class has room for the largest request. A
  // single source then keeps one acceptance per cycle.
  logic [        SLOT_W-1:0] slot_next;
  logic                      open_next;
  logic [NUM_EGRESS_SRC-1:0] src_eligible;
  logic [         SRC_W-1:0] arb_last_q;
  logic [         SRC_W-1:0] arb_pointer;
  logic                      arb_found;
  logic [         SRC_W-1:0] arb_next_index;
  logic                      blind_ok;

  assign slot_next = slot_count_q - SLOT_W'(arb_accept) + SLOT_W'(framer_arb_slot_free);
  assign open_next = link_ready_next && (slot_next != '0);

  // The need is split into its upper bits and a carry of 0 to 2 from the low
  // bits and the offset. The carry picks a room with that much taken off, and
  // the upper bits are compared with it, so no subtract follows the request.
  always_comb begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      logic                     waiting;
      logic                     has_data;
      logic [              1:0] offset;
      logic [              4:0] low;
      logic [              1:0] carry;
      logic [DATA_CREDIT_W-1:0] upper;
      logic [  NUM_CLASS*2-1:0] fits;
      logic                     hdr_ok;
      logic                     data_ok;
      logic [DATA_CREDIT_W-1:0] room;

      waiting = src_tlptx_req_valid[s] && !(arb_accept && (arb_index == SRC_W'(s)));
      has_data = (src_tlptx_req[s].kind == EG_MEM_WR) || (src_tlptx_req[s].kind == EG_CPL_D);
      offset   = (src_tlptx_req[s].kind == EG_CPL_D) ? src_tlptx_req[s].cpl_lower_addr[1:0] :
                                                       src_tlptx_req[s].addr[1:0];
      low = 5'(src_tlptx_req[s].byte_count[3:0]) + 5'(offset);
      carry = (low == '0) ? 2'd0 : (low > 5'd16) ? 2'd2 : 2'd1;
      upper = DATA_CREDIT_W'(src_tlptx_req[s].byte_count[BYTE_COUNT_W-1:4]);

      // Non-posted requests carry no data
      fits = '1;
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (c != int'(CLASS_NON_POSTED)) begin
          for (int t = 0; t < 2; t++) begin
            room        = room_less[c][t][carry];
            fits[c*2+t] = room_valid[c][t][carry] && (room >= upper);
          end
        end
      end

      // The class is matched rather than used as an index, because its type
      // has a fourth code
      hdr_ok  = 1'b0;
      data_ok = 1'b0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (src_class[s] == tlp_class_e'(c)) begin
          hdr_ok  = hdr_next_ok[c];
          data_ok = !has_data || data_infinite_q[c] || fits[c*2+int'(class_taken[c])];
        end
      end
      src_eligible[s] = waiting && hdr_ok && data_ok && open_next;
    end
  end

  assign arb_pointer = arb_accept ? arb_index : arb_last_q;

  always_comb begin
    arb_found      = 1'b0;
    arb_next_index = '0;
    for (int k = 1; k <= NUM_EGRESS_SRC; k++) begin
      logic [SRC_W-1:0] candidate;
      candidate = arb_pointer + SRC_W'(k);
      if (!arb_found && src_eligible[candidate]) begin
        arb_found      = 1'b1;
        arb_next_index = candidate;
      end
    end
  end

  assign blind_ok = arb_accept && open_next && (&room_any_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q       <= '0;
      grant_index_q <= '0;
      grant_valid_q <= 1'b0;
      grant_blind_q <= 1'b0;
      arb_last_q    <= SRC_W'(NUM_EGRESS_SRC - 1);
    end else begin
      grant_valid_q <= arb_found || blind_ok;
      grant_blind_q <= !arb_found && blind_ok;
      if (arb_found) begin
        grant_q       <= NUM_EGRESS_SRC'(1) << arb_next_index;
        grant_index_q <= arb_next_index;
      end else if (blind_ok) begin
        grant_q <= NUM_EGRESS_SRC'(1) << arb_index;
      end else begin
        grant_q <= '0;
      end
      if (arb_accept) begin
        arb_last_q <= arb_index;
      end
    end
  end

  // The registered need is exact for a request seen at the grant, because the
  // source holds it
  logic [DATA_CREDIT_W-1:0] src_data_need_q[NUM_EGRESS_SRC];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      src_data_need_q[s] <= src_data_need[s];
    end
  end

  assign grant_need = grant_blind_q ? DATA_NEED_MAX : src_data_need_q[grant_index_q];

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
      arb_framer_req_s1 <= src_tlptx_req[arb_index];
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
    .arb_framer_valid_s1  (arb_framer_valid_s1),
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
        up = arb_framer_valid_s1 && (arb_framer_req_s1.func == FUNC_W'(f)) &&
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
