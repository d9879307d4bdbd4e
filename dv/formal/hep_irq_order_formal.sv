// =============================================================================
// hep_irq_order_formal.sv : formal harness of hep_irq message order
// =============================================================================

module hep_irq_order_formal
  import hep_pkg::*;
  import hep_irq_pkg::*;
#(
  parameter  int VFS          = 1,
  localparam int ENTRIES_USED = PF_VECTORS + VFS * VF_VECTORS
) (
  input logic       clk,
  input func_ctrl_t cfg_func_ctrl,
  input logic       tlptx_irq_req_ready,
  input logic       tlptx_irq_data_ready,
  input logic       xlate_irq_fault_valid,
  input fault_rec_t xlate_irq_fault,
  input logic       qmgr_irq_event_valid,
  input irq_event_t qmgr_irq_event,
  input logic       mmio_irq_event_valid,
  input irq_event_t mmio_irq_event,
  input reg_req_t   mmio_reg_req,
  input logic       mmio_reg_req_valid
);

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // Uninitialized and never written, so it holds one arbitrary entry
  logic [INDEX_W-1:0] watch_entry;

  always_ff @(posedge clk) watch_entry <= watch_entry;

  always @(posedge clk) assume (watch_entry < INDEX_W'(ENTRIES_USED));

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic        req_valid;
  egress_req_t req;

  /* verilator lint_off PINCONNECTEMPTY */
  hep_irq #(
    .VFS(VFS)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_func_ctrl        (cfg_func_ctrl),
    .irq_cfg_quiesce_ack  (),
    .irq_cfg_reset_ack    (),
    .irq_tlptx_req_valid  (req_valid),
    .irq_tlptx_req        (req),
    .tlptx_irq_req_ready  (tlptx_irq_req_ready),
    .irq_tlptx_data_valid (),
    .irq_tlptx_data       (),
    .tlptx_irq_data_ready (tlptx_irq_data_ready),
    .xlate_irq_fault_valid(xlate_irq_fault_valid),
    .xlate_irq_fault      (xlate_irq_fault),
    .irq_xlate_fault_ready(),
    .qmgr_irq_event_valid (qmgr_irq_event_valid),
    .qmgr_irq_event       (qmgr_irq_event),
    .irq_qmgr_event_ready (),
    .mmio_irq_event_valid (mmio_irq_event_valid),
    .mmio_irq_event       (mmio_irq_event),
    .irq_mmio_event_ready (),
    .mmio_reg_req         (mmio_reg_req),
    .mmio_reg_req_valid   (mmio_reg_req_valid),
    .reg_mmio_rsp_valid   (),
    .reg_mmio_rsp         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hep_irq_order_props #(
    .WATCH_ALL(1'b0)
  ) u_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .event_taken   (dut.moderation_valid && dut.moderation_ready),
    .event_index   (dut.moderation_index),
    .close_set     (ENTRIES'(dut.event_set)),
    .pick_valid    (dut.engine_pick),
    .pick_index    (dut.pick_index),
    .withdraw_valid(dut.engine_withdraw),
    .message_accept(dut.message_granted),
    .message_index (dut.engine_index_q),
    .watch_entry_i (watch_entry)
  );


  // ===========================================================================
  // Bus Master Enable
  // ===========================================================================
  // A request first presented in cycle t had its function's Bus Master
  // Enable set in cycle t - 2

  logic [NUM_FUNC-1:0] master_d1_q;
  logic [NUM_FUNC-1:0] master_d2_q;
  logic                request_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      master_d1_q    <= '0;
      master_d2_q    <= '0;
      request_held_q <= 1'b0;
    end else begin
      master_d1_q    <= cfg_func_ctrl.bus_master;
      master_d2_q    <= master_d1_q;
      request_held_q <= req_valid && !tlptx_irq_req_ready;
    end
  end

  p_master_silent :
  assert property (@(posedge clk) !rst_n || !req_valid || request_held_q
                   || master_d2_q[req.func]);

endmodule
