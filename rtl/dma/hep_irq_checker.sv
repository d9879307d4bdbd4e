// =============================================================================
// hep_irq_checker.sv : egress handshakes and fault record intake
// =============================================================================

module hep_irq_checker
  import hep_pkg::*;
(
  input logic         clk,
  input logic         rst_n,
  input logic         irq_tlptx_req_valid,
  input egress_req_t  irq_tlptx_req,
  input logic         tlptx_irq_req_ready,
  input logic         irq_tlptx_data_valid,
  input egress_data_t irq_tlptx_data,
  input logic         tlptx_irq_data_ready,
  input logic         xlate_irq_fault_valid,
  input fault_rec_t   xlate_irq_fault,
  input logic         irq_xlate_fault_ready,
  input func_ctrl_t   cfg_func_ctrl,
  input logic         mmio_reg_req_valid,
  input reg_req_t     mmio_reg_req,
  input logic         reg_mmio_rsp_valid
);

  assert_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_tlptx_req_valid && !tlptx_irq_req_ready |=> irq_tlptx_req_valid
      && $stable(
    irq_tlptx_req
  ));

  assert_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_tlptx_data_valid && !tlptx_irq_data_ready |=> irq_tlptx_data_valid
      && $stable(
    irq_tlptx_data
  ));

  // One payload beat follows each accepted request, before the next request
  assert_data_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_tlptx_req_valid && tlptx_irq_req_ready |=> irq_tlptx_data_valid
      && !irq_tlptx_req_valid);

  assert_only_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_tlptx_req_valid |-> irq_tlptx_req.kind == EG_MEM_WR);

  // No message of a function leaves past its quiesce point
  assert_quiesced_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_tlptx_req_valid && tlptx_irq_req_ready |-> !cfg_func_ctrl.quiesced[irq_tlptx_req.func]);

  // A request first presented in cycle t had its function's Bus Master
  // Enable set in cycle t - 2. One presented earlier stays until taken.
  logic [NUM_FUNC-1:0] master_d1_q;
  logic [NUM_FUNC-1:0] master_d2_q;
  logic                request_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_d1_q    <= '0;
      master_d2_q    <= '0;
      request_held_q <= 1'b0;
    end else begin
      master_d1_q    <= cfg_func_ctrl.bus_master;
      master_d2_q    <= master_d1_q;
      request_held_q <= irq_tlptx_req_valid && !tlptx_irq_req_ready;
    end
  end

  assert_master_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_tlptx_req_valid && !request_held_q |-> master_d2_q[irq_tlptx_req.func]);

  assert_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlate_irq_fault_valid && !irq_xlate_fault_ready |=> xlate_irq_fault_valid
      && $stable(
    xlate_irq_fault
  ));

  assert_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmio_reg_req_valid && !mmio_reg_req.write |=> ##1 reg_mmio_rsp_valid);

endmodule

bind hep_irq hep_irq_checker u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .irq_tlptx_req_valid  (irq_tlptx_req_valid),
  .irq_tlptx_req        (irq_tlptx_req),
  .tlptx_irq_req_ready  (tlptx_irq_req_ready),
  .irq_tlptx_data_valid (irq_tlptx_data_valid),
  .irq_tlptx_data       (irq_tlptx_data),
  .tlptx_irq_data_ready (tlptx_irq_data_ready),
  .xlate_irq_fault_valid(xlate_irq_fault_valid),
  .xlate_irq_fault      (xlate_irq_fault),
  .irq_xlate_fault_ready(irq_xlate_fault_ready),
  .cfg_func_ctrl        (cfg_func_ctrl),
  .mmio_reg_req_valid   (mmio_reg_req_valid),
  .mmio_reg_req         (mmio_reg_req),
  .reg_mmio_rsp_valid   (reg_mmio_rsp_valid)
);
