// =============================================================================
// hep_dma_rx_intake.sv : RX DMA frame intake, context caps and holds
// =============================================================================

module hep_dma_rx_intake
  import hep_pkg::*;
#(
  parameter  int unsigned CONTEXTS  = DMA_RX_CTX,
  parameter  int unsigned CAP_W     = 6,
  localparam int unsigned CTX_W     = $clog2(CONTEXTS),
  localparam int unsigned FUNC_SPAN = 1 << FUNC_W
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  func_ctrl_t                 cfg_func_ctrl,
  output logic       [ NUM_FUNC-1:0] dmarx_cfg_quiesce_ack,
  output logic       [ NUM_FUNC-1:0] dmarx_cfg_reset_ack,
  input  logic                       port0_dmarx_frame_valid,
  input  rx_frame_t                  port0_dmarx_frame,
  output logic                       dmarx_port0_frame_ready,
  input  logic                       port1_dmarx_frame_valid,
  input  rx_frame_t                  port1_dmarx_frame,
  output logic                       dmarx_port1_frame_ready,
  input  reg_req_t                   mmio_reg_req,
  input  logic                       mmio_reg_req_valid,
  output logic                       reg_mmio_rsp_valid,
  output reg_rsp_t                   reg_mmio_rsp,
  input  logic       [ CONTEXTS-1:0] ctx_free,
  input  logic                       finish_from_intake,
  input  logic                       finish_from_ctx,
  input  logic       [   FUNC_W-1:0] finish_func,
  output rx_frame_t                  intake_frame_q,
  output logic                       intake_port_q,
  output logic                       intake_disabled,
  output logic                       intake_drop,
  output logic                       alloc,
  output logic       [    CTX_W-1:0] alloc_ctx,
  output logic       [FUNC_SPAN-1:0] func_quiesce,
  output logic       [ NUM_FUNC-1:0] dmarx_port_func_ready
);

  localparam logic [CAP_W-1:0] CAP_MAX = CAP_W'(DMA_RX_CTX / 2);
  localparam logic [9:0] CAP_REGION = PF_DMA_RX_BASE[19:10];

  logic [ NUM_FUNC-1:0][CAP_W-1:0] held_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Function state padded to the whole index range. An index above the last
  // VF then reads as a closed function rather than past the end.
  logic [FUNC_SPAN-1:0]            func_open;
  logic [    CAP_W-1:0]            cap_view  [FUNC_SPAN];

  logic [    CAP_W-1:0]            ctx_cap_q [ NUM_FUNC];
  logic [   FUNC_W-1:0]            reg_func;
  logic                            reg_hit;

  assign reg_func = mmio_reg_req.offset[9:3];
  assign reg_hit  = !mmio_reg_req.vf_bar && (mmio_reg_req.offset[19:10] == CAP_REGION) &&
                    (mmio_reg_req.offset[2:0] == 3'd0) && (reg_func < FUNC_W'(NUM_FUNC));

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_cap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_cap_q[f] <= CAP_MAX;
      end else if (cfg_func_ctrl.reset_req[PF_FUNC]) begin
        ctx_cap_q[f] <= CAP_MAX;
      end else if (mmio_reg_req_valid && mmio_reg_req.write && reg_hit &&
                   mmio_reg_req.byte_enable[0] && reg_func == FUNC_W'(f)) begin
        ctx_cap_q[f] <= (mmio_reg_req.wdata[CAP_W-1:0] > CAP_MAX) ? CAP_MAX :
            mmio_reg_req.wdata[CAP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
      reg_mmio_rsp       <= '0;
    end else begin
      reg_mmio_rsp_valid <= mmio_reg_req_valid && !mmio_reg_req.write;
      if (mmio_reg_req_valid && !mmio_reg_req.write) begin
        reg_mmio_rsp.rdata <= reg_hit ? 64'(cap_view[reg_func]) : '0;
      end
    end
  end

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic                 intake_valid_q;
  logic                 intake_prefer_q;
  logic                 intake_take;
  logic                 intake_pick;
  logic                 intake_done;
  logic                 intake_no_share;
  logic [FUNC_SPAN-1:0] func_take;
  logic                 offer0;
  logic                 offer1;

  assign func_open = {
    {(FUNC_SPAN - NUM_FUNC) {1'b0}},
    cfg_func_ctrl.enable & cfg_func_ctrl.bus_master & ~cfg_func_ctrl.quiesce_req
  };
  assign func_quiesce = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, cfg_func_ctrl.quiesce_req};

  // A frame is taken while its function holds fewer contexts than its cap,
  // counting the frame in the intake register. Frames of a closed function
  // or of a cap of zero are always taken, to be dropped here.
  for (genvar f = 0; f < FUNC_SPAN; f++) begin : g_view
    if (f < NUM_FUNC) begin : g_real
      logic [CAP_W:0] claimed;

      assign claimed = {1'b0, held_q[f]} +
          (CAP_W + 1)'(intake_valid_q && (intake_frame_q.func == FUNC_W'(f)));
      assign func_take[f] = !func_open[f] || (ctx_cap_q[f] == '0) ||
          (claimed < {1'b0, ctx_cap_q[f]});
      assign cap_view[f] = ctx_cap_q[f];
    end else begin : g_pad
      assign func_take[f] = 1'b1;
      assign cap_view[f]  = '0;
    end
  end

  // The ports pick their offers from this view, one cycle old. The take
  // decision below is exact, and a port withdraws an offer that is refused.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmarx_port_func_ready <= '0;
    end else begin
      dmarx_port_func_ready <= func_take[NUM_FUNC-1:0];
    end
  end

  assign intake_take             = !intake_valid_q || intake_done;
  assign offer0                  = port0_dmarx_frame_valid && func_take[port0_dmarx_frame.func];
  assign offer1                  = port1_dmarx_frame_valid && func_take[port1_dmarx_frame.func];

  // Alternate between the ports when both offer a frame
  assign intake_pick             = offer1 && (!offer0 || intake_prefer_q);

  assign dmarx_port0_frame_ready = intake_take && offer0 && !intake_pick;
  assign dmarx_port1_frame_ready = intake_take && intake_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q  <= 1'b0;
      intake_port_q   <= 1'b0;
      intake_prefer_q <= 1'b0;
    end else if (intake_take) begin
      intake_valid_q <= offer0 || offer1;
      intake_port_q  <= intake_pick;
      if (offer0 || offer1) begin
        intake_prefer_q <= !intake_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_take) begin
      intake_frame_q <= intake_pick ? port1_dmarx_frame : port0_dmarx_frame;
    end
  end

  assign intake_disabled = !func_open[intake_frame_q.func];
  assign intake_no_share = (cap_view[intake_frame_q.func] == '0);
  assign intake_drop     = intake_valid_q && (intake_disabled || intake_no_share);

  always_comb begin
    alloc_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_free[c]) alloc_ctx = CTX_W'(c);
    end
  end

  assign alloc       = intake_valid_q && !intake_drop && (|ctx_free);
  assign intake_done = alloc || finish_from_intake;


  // ===========================================================================
  // Contexts held per function, quiesce and reset
  // ===========================================================================

  hep_func_hold #(
    .NUM_FUNC(NUM_FUNC),
    .FUNC_W  (FUNC_W),
    .COUNT_W (CAP_W)
  ) u_hold (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (intake_valid_q),
    .in_claim   (alloc),
    .in_func    (intake_frame_q.func),
    .out_valid  (finish_from_ctx),
    .out_func   (finish_func),
    .quiesce_req(cfg_func_ctrl.quiesce_req),
    .reset_req  (cfg_func_ctrl.reset_req),
    .held_q     (held_q),
    .quiesce_ack(dmarx_cfg_quiesce_ack),
    .reset_ack  (dmarx_cfg_reset_ack)
  );

endmodule
