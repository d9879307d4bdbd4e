// =============================================================================
// hep_tlp_tx_checker.sv : assertions bound to hep_tlp_tx
// =============================================================================

`ifndef SYNTHESIS

module hep_tlp_tx_checker
  import hep_pkg::*;
(
  input logic                             clk,
  input logic                             rst_n,
  input logic        [        DATA_W-1:0] pcie_tx_data,
  input logic                             pcie_tx_sop,
  input logic                             pcie_tx_eop,
  input logic        [    DW_INDEX_W-1:0] pcie_tx_eop_dw,
  input logic                             pcie_tx_valid,
  input logic                             pcie_tx_ready,
  input logic        [  HDR_CREDIT_W-1:0] limit_ph,
  input logic        [ DATA_CREDIT_W-1:0] limit_pd,
  input logic        [  HDR_CREDIT_W-1:0] limit_nph,
  input logic        [  HDR_CREDIT_W-1:0] limit_cplh,
  input logic        [ DATA_CREDIT_W-1:0] limit_cpld,
  input logic        [               4:0] limit_infinite,
  input logic                             pcie_link_up,
  input func_ctrl_t                       cfg_func_ctrl,
  input logic        [      NUM_FUNC-1:0] tlptx_cfg_quiesce_ack,
  input logic        [      NUM_FUNC-1:0] tlptx_cfg_reset_ack,
  input logic                             tlptx_cpl_sent_valid,
  input logic        [         TAG_W-1:0] tlptx_cpl_sent_tag,
  input logic                             tlptx_cpl_drop_valid,
  input logic        [         TAG_W-1:0] tlptx_cpl_drop_tag,
  input logic        [NUM_EGRESS_SRC-1:0] withdraw_taken,
  input logic                             framer_valid,
  input egress_kind_e                     framer_kind,
  input logic        [        FUNC_W-1:0] framer_func,
  input logic                             src_tlptx_req_valid   [NUM_EGRESS_SRC],
  input egress_req_t                      src_tlptx_req         [NUM_EGRESS_SRC],
  input logic                             tlptx_src_req_ready   [NUM_EGRESS_SRC]
);

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  typedef struct packed {
    egress_kind_e            kind;
    logic [FUNC_W-1:0]       func;
    logic [1:0]              offset;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [TAG_W-1:0]        tag;
  } accepted_t;

  // A take is an acceptance unless the read is withdrawn
  logic      [NUM_EGRESS_SRC-1:0] accept;
  accepted_t                      accepted;

  always_comb begin
    accepted = '0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      accept[s] = src_tlptx_req_valid[s] && tlptx_src_req_ready[s] && !withdraw_taken[s];
      if (accept[s]) begin
        accepted.kind = src_tlptx_req[s].kind;
        accepted.func = src_tlptx_req[s].func;
        accepted.byte_count = src_tlptx_req[s].byte_count;
        accepted.tag        = src_tlptx_req[s].tag;
        accepted.offset     = (src_tlptx_req[s].kind == EG_CPL_D) ?
                              src_tlptx_req[s].cpl_lower_addr[1:0] : src_tlptx_req[s].addr[1:0];
      end
    end
  end

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept));

  // The grant register holds the link state of the cycle before
  logic link_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= pcie_link_up;
    end
  end

  a_accept_link_up :
  assert property (@(posedge clk) disable iff (!rst_n) (accept != '0) |-> link_up_q);

  a_accept_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(accept));

  // Grants are chosen a cycle ahead, from the request each source presents.
  // The waiting request is held in flops and compared with |-> instead of
  // |=> and $stable, because Verilator 5.052 samples a variable declared in
  // a generate loop from the first iteration only.
  for (genvar s = 0; s < NUM_EGRESS_SRC; s++) begin : g_hold
    egress_req_t held_req;
    logic        waiting_q;
    egress_req_t waiting_req_q;

    assign held_req = src_tlptx_req[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q     <= 1'b0;
        waiting_req_q <= '0;
      end else begin
        waiting_q     <= src_tlptx_req_valid[s] && !tlptx_src_req_ready[s];
        waiting_req_q <= held_req;
      end
    end

    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q |-> src_tlptx_req_valid[s] && held_req == waiting_req_q);
  end

  // No request or message of a function leaves after its quiesce point
  a_quiesced_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (accept != '0) && !(accepted.kind inside {EG_CPL, EG_CPL_D}) |->
    !cfg_func_ctrl.quiesced[accepted.func]);

  // ===========================================================================
  // Reads dropped after acceptance
  // ===========================================================================

  // A read accepted in a cycle in which its function was blocked at the
  // inputs is dropped in the next cycle and never reaches the framer
  logic [NUM_FUNC-1:0] blocked_q1;
  logic                accepted_q;
  egress_kind_e        accepted_q_kind;
  logic [  FUNC_W-1:0] accepted_q_func;
  logic [   TAG_W-1:0] accepted_q_tag;
  logic                stage_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q1      <= '0;
      accepted_q      <= 1'b0;
      accepted_q_kind <= EG_MEM_RD;
      accepted_q_func <= '0;
      accepted_q_tag  <= '0;
    end else begin
      blocked_q1      <= cfg_func_ctrl.quiesce_req | ~cfg_func_ctrl.bus_master;
      accepted_q      <= (accept != '0);
      accepted_q_kind <= accepted.kind;
      accepted_q_func <= accepted.func;
      accepted_q_tag  <= accepted.tag;
    end
  end

  assign stage_drop = accepted_q && (accepted_q_kind == EG_MEM_RD) &&
                      (32'(accepted_q_func) < NUM_FUNC) && blocked_q1[accepted_q_func];

  a_stage_drop :
  assert property (@(posedge clk) disable iff (!rst_n) framer_valid == (accepted_q && !stage_drop));

  // No read is handed to the framer one cycle or more after its function
  // was first seen blocked
  a_handed_read_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    framer_valid && (framer_kind == EG_MEM_RD) |-> !blocked_q1[framer_func]);

  // ===========================================================================
  // Credits, tracked apart from the design
  // ===========================================================================

  logic [ HDR_CREDIT_W-1:0] ph_used_q;
  logic [ HDR_CREDIT_W-1:0] nph_used_q;
  logic [ HDR_CREDIT_W-1:0] cplh_used_q;
  logic [DATA_CREDIT_W-1:0] pd_used_q;
  logic [DATA_CREDIT_W-1:0] cpld_used_q;
  logic [DATA_CREDIT_W-1:0] data_credits;
  logic [   BYTE_COUNT_W:0] payload_dwords;

  always_comb begin
    payload_dwords = ({1'b0, accepted.byte_count} + (BYTE_COUNT_W + 1)'(accepted.offset) + 14'd3) / 4;
    data_credits = (accepted.kind inside {EG_MEM_WR, EG_CPL_D}) ?
                   DATA_CREDIT_W'((32'(payload_dwords) + 32'd3) / 4) : '0;
  end

  function automatic logic within_limit(int unsigned limit, int unsigned used, int unsigned need,
                                        int unsigned field_w);
    int unsigned margin;
    margin = (limit - used - need) % (1 << field_w);
    return margin <= (1 << (field_w - 1));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_used_q   <= '0;
      nph_used_q  <= '0;
      cplh_used_q <= '0;
      pd_used_q   <= '0;
      cpld_used_q <= '0;
    end else if (!pcie_link_up) begin
      ph_used_q   <= '0;
      nph_used_q  <= '0;
      cplh_used_q <= '0;
      pd_used_q   <= '0;
      cpld_used_q <= '0;
    end else if (accept != '0) begin
      case (accepted.kind)
        EG_MEM_RD: nph_used_q <= nph_used_q + 1'b1 - HDR_CREDIT_W'(stage_drop && link_up_q);
        EG_CPL, EG_CPL_D: begin
          cplh_used_q <= cplh_used_q + 1'b1;
          cpld_used_q <= cpld_used_q + data_credits;
        end
        default: begin
          ph_used_q <= ph_used_q + 1'b1;
          pd_used_q <= pd_used_q + data_credits;
        end
      endcase
      if (accepted.kind != EG_MEM_RD && stage_drop && link_up_q) begin
        nph_used_q <= nph_used_q - 1'b1;
      end
    end else if (stage_drop && link_up_q) begin
      nph_used_q <= nph_used_q - 1'b1;
    end
  end

  // A request taken in the cycle in which pcie_link_up falls was granted on
  // the credits of the link that ends, so it is not checked against the
  // limits of that cycle
  a_posted_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (accept != '0) && pcie_link_up && (accepted.kind inside {EG_MEM_WR, EG_MSG}) |->
    (limit_infinite[0] ||
     within_limit(
    32'(limit_ph), 32'(ph_used_q), 32'(1), HDR_CREDIT_W
  )) && (limit_infinite[1] || (data_credits == '0) || within_limit(
    32'(limit_pd), 32'(pd_used_q), 32'(data_credits), DATA_CREDIT_W
  )));

  a_non_posted_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (accept != '0) && pcie_link_up && (accepted.kind == EG_MEM_RD) |->
    limit_infinite[2] ||
    within_limit(
    32'(limit_nph), 32'(nph_used_q), 32'(1), HDR_CREDIT_W
  ));

  a_completion_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (accept != '0) && pcie_link_up && (accepted.kind inside {EG_CPL, EG_CPL_D}) |->
    (limit_infinite[3] ||
     within_limit(
    32'(limit_cplh), 32'(cplh_used_q), 32'(1), HDR_CREDIT_W
  )) && (limit_infinite[4] || (data_credits == '0) || within_limit(
    32'(limit_cpld), 32'(cpld_used_q), 32'(data_credits), DATA_CREDIT_W
  )));

  // ===========================================================================
  // Request fields
  // ===========================================================================

  a_request_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    (accept != '0) |->
    ((accepted.kind == EG_MEM_RD) && (accepted.byte_count inside {[1 : PAGE_BYTES]})) ||
    ((accepted.kind inside {EG_MEM_WR, EG_CPL_D}) &&
     (accepted.byte_count inside {[1 : MPS_BYTES_MAX]})) ||
    (accepted.kind inside {EG_CPL, EG_MSG}));

  a_func_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (accept != '0) |-> 32'(accepted.func) < NUM_FUNC);

  // ===========================================================================
  // TX stream
  // ===========================================================================

  logic tx_inside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_inside_q <= 1'b0;
    end else if (pcie_tx_valid && pcie_tx_ready) begin
      tx_inside_q <= !pcie_tx_eop;
    end
  end

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pcie_tx_valid && !pcie_tx_ready |=> pcie_tx_valid && $stable(
    {pcie_tx_data, pcie_tx_sop, pcie_tx_eop, pcie_tx_eop_dw}
  ));

  a_tx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    pcie_tx_valid && pcie_tx_ready && !pcie_tx_eop |=> pcie_tx_valid);

  a_tx_sop_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    pcie_tx_valid |-> (pcie_tx_sop == !tx_inside_q));

  a_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    pcie_tx_valid
  ) && (!pcie_tx_valid || !$isunknown(
    {pcie_tx_sop, pcie_tx_eop, pcie_tx_eop_dw}
  )));

  // ===========================================================================
  // Withdrawn reads and read notices
  // ===========================================================================

  logic [NUM_FUNC-1:0] blocked_q2;
  logic                withdrawn_q;
  logic [   TAG_W-1:0] withdrawn_tag_q;
  logic                read_sop;
  logic                read_sop_q;
  logic [   TAG_W-1:0] read_sop_tag_q;
  logic [   TAG_W-1:0] withdrawn_tag;

  always_comb begin
    withdrawn_tag = '0;
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      withdrawn_tag |= withdraw_taken[s] ? src_tlptx_req[s].tag : '0;
    end
  end

  // Fmt and type of an MRd32 or MRd64 in header byte 0
  assign read_sop = pcie_tx_valid && pcie_tx_ready && pcie_tx_sop &&
                    (pcie_tx_data[7:0] & 8'hdf) == 8'h00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q2      <= '0;
      withdrawn_q     <= 1'b0;
      withdrawn_tag_q <= '0;
      read_sop_q      <= 1'b0;
      read_sop_tag_q  <= '0;
    end else begin
      blocked_q2      <= blocked_q1;
      withdrawn_q     <= (withdraw_taken != '0);
      withdrawn_tag_q <= withdrawn_tag;
      read_sop_q      <= read_sop;
      read_sop_tag_q  <= pcie_tx_data[55:48];
    end
  end

  a_withdraw_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(withdraw_taken));

  // Only a read whose function was blocked two cycles before is withdrawn
  for (genvar s = 0; s < NUM_EGRESS_SRC; s++) begin : g_withdraw
    a_withdraw_blocked_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      withdraw_taken[s] |-> (src_tlptx_req[s].kind == EG_MEM_RD) &&
      (32'(src_tlptx_req[s].func) < NUM_FUNC) && blocked_q2[src_tlptx_req[s].func]);
  end

  // A withdrawal has its notice in the next cycle. A drop at the accepted
  // stage has it in the next cycle or the one after, and an older one first.
  logic             drop_wait_q1;
  logic [TAG_W-1:0] drop_tag_q1;
  logic             drop_wait_q2;
  logic [TAG_W-1:0] drop_tag_q2;
  logic             drop_told_q1;

  assign drop_told_q1 = drop_wait_q1 && tlptx_cpl_drop_valid && !withdrawn_q && !drop_wait_q2 &&
                        (tlptx_cpl_drop_tag == drop_tag_q1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_wait_q1 <= 1'b0;
      drop_tag_q1  <= '0;
      drop_wait_q2 <= 1'b0;
      drop_tag_q2  <= '0;
    end else begin
      drop_wait_q1 <= stage_drop;
      drop_tag_q1  <= accepted_q_tag;
      drop_wait_q2 <= drop_wait_q1 && !drop_told_q1;
      drop_tag_q2  <= drop_tag_q1;
    end
  end

  a_withdraw_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
    withdrawn_q |-> tlptx_cpl_drop_valid && tlptx_cpl_drop_tag == withdrawn_tag_q);

  a_stage_drop_notice_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop_wait_q2 |-> !withdrawn_q && tlptx_cpl_drop_valid && tlptx_cpl_drop_tag == drop_tag_q2);

  a_drop_notice_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlptx_cpl_drop_valid |-> withdrawn_q || drop_wait_q2 || drop_told_q1);

  // Reads handed to the framer, in stream order, marked when their function
  // was blocked in the cycle before the hand-over. None of them may leave.
  localparam int SHADOW_DEPTH = 16;

  logic [SHADOW_DEPTH-1:0] shadow_read_q;
  logic [SHADOW_DEPTH-1:0] shadow_blocked_q;
  logic [             3:0] shadow_head_q;
  logic [             3:0] shadow_tail_q;
  logic [             4:0] shadow_count_q;
  logic                    stream_start_taken;

  assign stream_start_taken = pcie_tx_valid && pcie_tx_ready && pcie_tx_sop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_q    <= '0;
      shadow_blocked_q <= '0;
      shadow_head_q    <= '0;
      shadow_tail_q    <= '0;
      shadow_count_q   <= '0;
    end else begin
      if (framer_valid) begin
        shadow_read_q[shadow_tail_q]    <= (framer_kind == EG_MEM_RD);
        shadow_blocked_q[shadow_tail_q] <= (framer_kind == EG_MEM_RD) &&
                                           blocked_q1[framer_func];
        shadow_tail_q                   <= shadow_tail_q + 1'b1;
      end
      if (stream_start_taken) begin
        shadow_head_q <= shadow_head_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + 5'(framer_valid) - 5'(stream_start_taken);
    end
  end

  a_shadow_room :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q < 5'(SHADOW_DEPTH));

  a_stream_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_start_taken |-> (shadow_count_q != '0) && (shadow_read_q[shadow_head_q] == read_sop));

  a_no_blocked_read_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_start_taken && read_sop |-> !shadow_blocked_q[shadow_head_q]);

  a_sent_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlptx_cpl_sent_valid == read_sop_q &&
    (!tlptx_cpl_sent_valid || tlptx_cpl_sent_tag == read_sop_tag_q));

  // ===========================================================================
  // Acknowledges
  // ===========================================================================

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_ack
    a_quiesce_ack_requested :
    assert property (@(posedge clk) disable iff (!rst_n) tlptx_cfg_quiesce_ack[f] |-> $past(
      cfg_func_ctrl.quiesce_req[f]
    ));

    a_reset_ack_requested :
    assert property (@(posedge clk) disable iff (!rst_n) tlptx_cfg_reset_ack[f] |-> $past(
      cfg_func_ctrl.reset_req[f]
    ));
  end

endmodule

bind hep_tlp_tx hep_tlp_tx_checker u_checker (
  .clk(clk),
  .rst_n(rst_n),
  .pcie_tx_data(pcie_tx_data),
  .pcie_tx_sop(pcie_tx_sop),
  .pcie_tx_eop(pcie_tx_eop),
  .pcie_tx_eop_dw(pcie_tx_eop_dw),
  .pcie_tx_valid(pcie_tx_valid),
  .pcie_tx_ready(pcie_tx_ready),
  .limit_ph(pcie_tlptx_credit_limit.ph),
  .limit_pd(pcie_tlptx_credit_limit.pd),
  .limit_nph(pcie_tlptx_credit_limit.nph),
  .limit_cplh(pcie_tlptx_credit_limit.cplh),
  .limit_cpld(pcie_tlptx_credit_limit.cpld),
  .limit_infinite({
    pcie_tlptx_credit_limit.cpld_inf,
    pcie_tlptx_credit_limit.cplh_inf,
    pcie_tlptx_credit_limit.nph_inf,
    pcie_tlptx_credit_limit.pd_inf,
    pcie_tlptx_credit_limit.ph_inf
  }),
  .pcie_link_up(pcie_link_up),
  .cfg_func_ctrl(cfg_func_ctrl),
  .tlptx_cfg_quiesce_ack(tlptx_cfg_quiesce_ack),
  .tlptx_cfg_reset_ack(tlptx_cfg_reset_ack),
  .tlptx_cpl_sent_valid(tlptx_cpl_sent_valid),
  .tlptx_cpl_sent_tag(tlptx_cpl_sent_tag),
  .tlptx_cpl_drop_valid(tlptx_cpl_drop_valid),
  .tlptx_cpl_drop_tag(tlptx_cpl_drop_tag),
  .withdraw_taken(withdraw_taken),
  .framer_valid(framer_valid),
  .framer_kind(arb_framer_req_s1.kind),
  .framer_func(arb_framer_req_s1.func),
  .src_tlptx_req_valid(src_tlptx_req_valid),
  .src_tlptx_req(src_tlptx_req),
  .tlptx_src_req_ready(tlptx_src_req_ready)
);

`endif
