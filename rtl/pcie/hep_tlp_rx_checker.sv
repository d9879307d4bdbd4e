// =============================================================================
// hep_tlp_rx_checker.sv : assertions bound to hep_tlp_rx
// =============================================================================

`ifndef SYNTHESIS

module hep_tlp_rx_checker
  import hep_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     pcie_rx_sop,
  input logic                     pcie_rx_eop,
  input logic                     pcie_rx_valid,
  input logic                     pcie_np_credit_return,
  input logic                     tlprx_cfg_req_valid,
  input logic        [FUNC_W-1:0] cfg_req_func,
  input logic                     tlprx_mmio_req_valid,
  input logic        [FUNC_W-1:0] mmio_req_func,
  input logic        [       1:0] mmio_req_length,
  input logic        [       7:0] mmio_req_byte_enable,
  input logic                     tlprx_cfg_err_valid,
  input err_kind_e                err_kind,
  input logic                     tlprx_tlptx_req_valid,
  input egress_req_t              tlprx_tlptx_req,
  input logic                     tlptx_tlprx_req_ready,
  input logic                     np_arrival,
  input logic                     ur_push,
  input logic                     ur_push_ready,
  input logic        [       3:0] ur_count
);

  // ===========================================================================
  // RX stream
  // ===========================================================================

  logic rx_inside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_inside_q <= 1'b0;
    end else if (pcie_rx_valid) begin
      rx_inside_q <= !pcie_rx_eop;
    end
  end

  a_rx_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
    pcie_rx_valid |-> (pcie_rx_sop == !rx_inside_q));

  // ===========================================================================
  // Routed requests
  // ===========================================================================

  a_one_route :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {tlprx_cfg_req_valid, tlprx_mmio_req_valid}
  ));

  a_cfg_func :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlprx_cfg_req_valid |-> 32'(cfg_req_func) < NUM_FUNC);

  a_mmio_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlprx_mmio_req_valid |-> (mmio_req_length inside {2'd1, 2'd2}) &&
    (32'(mmio_req_func) < NUM_FUNC));

  a_mmio_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlprx_mmio_req_valid && (mmio_req_length == 2'd1) |->
    (mmio_req_byte_enable[7:4] == '0) || (mmio_req_byte_enable[3:0] == '0));

  a_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlprx_cfg_err_valid |-> err_kind != ERR_NONE);

  // ===========================================================================
  // UR completions and credits
  // ===========================================================================

  a_ur_room :
  assert property (@(posedge clk) disable iff (!rst_n) ur_push |-> ur_push_ready);

  a_ur_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlprx_tlptx_req_valid && !tlptx_tlprx_req_ready |=>
    tlprx_tlptx_req_valid && $stable(
    tlprx_tlptx_req
  ));

  a_ur_is_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlprx_tlptx_req_valid |-> (tlprx_tlptx_req.kind == EG_CPL) &&
    (tlprx_tlptx_req.cpl_status == CPL_UR));

  // Credits come back only for requests that arrived, and never more than
  // NP_REQ_MAX are held
  logic [4:0] np_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_held_q <= '0;
    end else begin
      np_held_q <= np_held_q + 5'(np_arrival) - 5'(pcie_np_credit_return);
    end
  end

  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n) pcie_np_credit_return |-> np_held_q != '0);

  a_ur_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(ur_count) <= np_held_q);

  a_np_limit :
  assert property (@(posedge clk) disable iff (!rst_n) np_held_q <= 5'(NP_REQ_MAX));

endmodule

bind hep_tlp_rx hep_tlp_rx_checker u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .pcie_rx_sop          (pcie_rx_sop),
  .pcie_rx_eop          (pcie_rx_eop),
  .pcie_rx_valid        (pcie_rx_valid),
  .pcie_np_credit_return(pcie_np_credit_return),
  .tlprx_cfg_req_valid  (tlprx_cfg_req_valid),
  .cfg_req_func         (tlprx_cfg_req.func),
  .tlprx_mmio_req_valid (tlprx_mmio_req_valid),
  .mmio_req_func        (tlprx_mmio_req.func),
  .mmio_req_length      (tlprx_mmio_req.length_dw),
  .mmio_req_byte_enable (tlprx_mmio_req.byte_enable),
  .tlprx_cfg_err_valid  (tlprx_cfg_err_valid),
  .err_kind             (tlprx_cfg_err.kind),
  .tlprx_tlptx_req_valid(tlprx_tlptx_req_valid),
  .tlprx_tlptx_req      (tlprx_tlptx_req),
  .tlptx_tlprx_req_ready(tlptx_tlprx_req_ready),
  .np_arrival           (req_valid_s5 && req_hdr_s5.non_posted),
  .ur_push              (ur_push),
  .ur_push_ready        (ur_push_ready),
  .ur_count             (4'(ur_count))
);

`endif
